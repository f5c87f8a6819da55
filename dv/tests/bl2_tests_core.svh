  // REGISTER HELPERS
  typedef struct {
    string       name;
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] fields;     // bits that software writes
    bit          disabled;   // written only while CTRL.ENABLE is 0
  } reg_desc_t;

  reg_desc_t reg_table[$];

  function automatic void add_reg(string name, logic [11:0] addr, logic [31:0] reset, logic [31:0] fields,
                                  bit disabled = 0);
    reg_desc_t desc;
    desc.name = name;
    desc.addr = addr;
    desc.reset = reset;
    desc.fields = fields;
    desc.disabled = disabled;
    reg_table.push_back(desc);
  endfunction

  // Offsets, reset values and field widths of the register tables of the interface
  // specification. STATUS, CTRL and INT_CLEAR are handled apart.
  function automatic void build_reg_table();
    reg_table.delete();
    add_reg("ID", 12'h000, 32'h424C_3200, 32'h0);
    add_reg("VERSION", 12'h004, 32'h0001_0000, 32'h0);
    add_reg("HOME", 12'h010, 32'h0000_001E, 32'h0000_FF3F, 1);
    add_reg("ADDR_LO_L", 12'h014, 32'h0, 32'hFFFF_FFFF, 1);
    add_reg("ADDR_LO_H", 12'h018, 32'h0, 32'h0000_03FF, 1);
    add_reg("ADDR_HI_L", 12'h01C, 32'h0, 32'hFFFF_FFFF, 1);
    add_reg("ADDR_HI_H", 12'h020, 32'h0000_0400, 32'h0000_07FF, 1);
    add_reg("RSV_BASE_L", 12'h024, 32'h0, 32'hFFFF_FFFF, 1);
    add_reg("RSV_BASE_H", 12'h028, 32'h0, 32'h0000_03FF, 1);
    add_reg("RSV_SIZE_L", 12'h02C, 32'h0, 32'hFFFF_FFFF, 1);
    add_reg("RSV_SIZE_H", 12'h030, 32'h0, 32'h0000_07FF, 1);
    add_reg("RSV_WAYS", 12'h034, 32'h0, 32'h0000_FFFF);
    add_reg("TO_XI", 12'h040, 32'd512, 32'h0000_FFFF);
    add_reg("TO_MEM", 12'h044, 32'd2048, 32'h0000_FFFF);
    add_reg("TO_PRESP", 12'h048, 32'd512, 32'h0000_FFFF);
    add_reg("TO_CRESP", 12'h04C, 32'd256, 32'h0000_FFFF);
    add_reg("TO_FRESP", 12'h050, 32'd4096, 32'h0000_FFFF);
    add_reg("TO_SNP", 12'h054, 32'd1024, 32'h0000_FFFF);
    add_reg("TO_LINK", 12'h058, 32'h4000_0100, 32'hFFFF_FFFF);
    add_reg("TO_FV", 12'h05C, 32'd4096, 32'h0000_FFFF);
    add_reg("LIMITS", 12'h060, 32'h0410_1040, 32'hFFFF_FFFF);
    add_reg("SNP_CRD", 12'h064, 32'd24, 32'h0000_003F);
    add_reg("CORE_CAP", 12'h068, 32'd8, 32'h0000_003F);
    add_reg("PF_THRESH", 12'h06C, 32'd8, 32'h0000_003F);
    add_reg("LINK_CTRL", 12'h070, 32'h0, 32'h0000_0707);
    add_reg("FENCE", 12'h074, 32'h0, 32'h0000_FFFF);
    add_reg("SCRUB", 12'h078, 32'd4096, 32'h0000_FFFF);
    add_reg("DEL_CTRL", 12'h07C, 32'h0, 32'h0003_FFFF);
    add_reg("LOG_STATUS", 12'h080, 32'h0, 32'h0);
    add_reg("LOG_ADDR_L", 12'h084, 32'h0, 32'h0);
    add_reg("LOG_ADDR_H", 12'h088, 32'h0, 32'h0);
    add_reg("LOG_SYND", 12'h08C, 32'h0, 32'h0);
    add_reg("INT_STATUS", 12'h090, 32'h0, 32'h0);
    add_reg("INT_ENABLE", 12'h094, 32'h0, 32'h0000_0003);
    add_reg("ERR_CNT", 12'h0A0, 32'h0, 32'hFFFF_FFFF);
    add_reg("FATAL_CNT", 12'h0A4, 32'h0, 32'hFFFF_FFFF);
    add_reg("LOG_OVF_CNT", 12'h0A8, 32'h0, 32'hFFFF_FFFF);
    add_reg("CE_CNT", 12'h0AC, 32'h0, 32'hFFFF_FFFF);
    for (int u = 0; u < 16; u++)
      add_reg($sformatf("UNIT_CNT[%0d]", u), 12'h100 + 12'(4 * u), 32'h0, 32'hFFFF_FFFF);
  endfunction

  // SNP_CRD takes 1 to 24 and LINK_CTRL must not let a link start its init, so their
  // patterns are chosen per register: every enabled link is held in its reset. DEL_CTRL
  // patterns leave START clear, so that no delete is started.
  function automatic logic [31:0] reg_pattern(reg_desc_t desc, int index);
    logic [31:0] patterns[5] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0};
    logic [31:0] crd[5] = '{32'd24, 32'd1, 32'd21, 32'd10, 32'd17};
    logic [31:0] link[5] = '{32'h707, 32'h700, 32'h302, 32'h000, 32'h0};
    logic [31:0] value;
    if (desc.name == "SNP_CRD") return crd[index];
    if (desc.name == "LINK_CTRL") return link[index];
    value = index == 4 ? 32'h9E37_79B9 * (32'(desc.addr) + 1) : patterns[index];
    if (desc.name == "DEL_CTRL") value[BL2_DEL_START_BIT] = 1'b0;
    return value;
  endfunction

  function automatic logic [31:0] reg_expected(reg_desc_t desc, logic [31:0] written);
    return (written & desc.fields) | (desc.reset & ~desc.fields);
  endfunction

  // Bits that the register table says read 0 whatever was written
  function automatic logic [31:0] reg_reads_zero(reg_desc_t desc);
    if (desc.name == "DEL_CTRL") return 32'h1 << BL2_DEL_START_BIT;
    return 32'h0;
  endfunction

  // RESERVED-WAY WALK
  // A write that changes RSV_WAYS starts a walk over every set of every slice. The bound
  // allows twice the idle figure of the specification (about 5 x SETS cycles per changed
  // way) and a margin for flushes.
  function automatic int rsv_walk_bound(logic [15:0] changed);
    return 10 * SETS * $countones(changed) + 2000;
  endfunction

  // Writes RSV_WAYS and waits for STATUS.RSV_BUSY to fall. A second write while the walk
  // runs must be refused and leave the mask as the first write set it.
  task automatic rsv_ways_write(string when, logic [15:0] ways, bit try_refused = 1'b0);
    logic [31:0] previous;
    logic [31:0] status;
    logic [31:0] rdata;
    logic slverr;
    longint start;
    int bound;
    u_apb.read(BL2_REG_RSV_WAYS, previous);
    bound = rsv_walk_bound(previous[15:0] ^ ways);
    u_apb.access(1'b1, BL2_REG_RSV_WAYS, 32'(ways), rdata, slverr);
    start = cycle;
    if (slverr) begin
      tb_fail("test", $sformatf("%s: RSV_WAYS write of 0x%04h answered PSLVERR", when, ways));
      return;
    end
    if (try_refused && previous[15:0] != ways) begin
      u_apb.read(BL2_REG_STATUS, status);
      if (!status[BL2_STATUS_RSV_BUSY_BIT])
        tb_fail("test", $sformatf("%s: STATUS.RSV_BUSY low right after RSV_WAYS changed from 0x%04h to 0x%04h",
                                  when, previous[15:0], ways));
      else begin
        expect_access($sformatf("%s: RSV_WAYS write during the walk", when), 1'b1, BL2_REG_RSV_WAYS, 32'(~ways), 1'b1);
        expect_reg($sformatf("%s: RSV_WAYS after the refused write", when), BL2_REG_RSV_WAYS, 32'(ways));
      end
    end
    do u_apb.read(BL2_REG_STATUS, status);
    while (status[BL2_STATUS_RSV_BUSY_BIT] && cycle - start < bound);
    if (status[BL2_STATUS_RSV_BUSY_BIT])
      tb_fail("test", $sformatf("%s: STATUS.RSV_BUSY still high %0d cycles after RSV_WAYS changed from 0x%04h to 0x%04h",
                                when, bound, previous[15:0], ways));
  endtask

  task automatic expect_reg(string what, logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] value;
    logic slverr;
    u_apb.access(1'b0, addr, 32'h0, value, slverr);
    if (slverr) tb_fail("test", $sformatf("%s (0x%03h) read answered PSLVERR", what, addr));
    else if ((value & mask) != (expected & mask))
      tb_fail("test", $sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h under mask 0x%08h",
                                what, addr, value, expected, mask));
  endtask

  task automatic expect_access(string what, bit write, logic [11:0] addr, logic [31:0] wdata, bit slverr_expected);
    logic [31:0] rdata;
    logic slverr;
    u_apb.access(write, addr, wdata, rdata, slverr);
    if (slverr != slverr_expected)
      tb_fail("test", $sformatf("%s: %s of 0x%03h answered PSLVERR=%0d, expected %0d", what,
                                write ? "write" : "read", addr, slverr, slverr_expected));
    if (!write && slverr_expected && rdata != 0)
      tb_fail("test", $sformatf("%s: read of undefined address 0x%03h returned 0x%08h, expected 0", what, addr, rdata));
  endtask

  function automatic logic [11:0] unit_cnt_addr(int unit);
    return BL2_REG_UNIT_CNT + 12'(4 * unit);
  endfunction

  // Counters, log and interrupt status start from zero.
  task automatic clear_events();
    u_apb.write(BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
    u_apb.write(BL2_REG_INT_CLEAR, 32'h3);
    u_apb.write(BL2_REG_ERR_CNT, 32'h0);
    u_apb.write(BL2_REG_FATAL_CNT, 32'h0);
    u_apb.write(BL2_REG_LOG_OVF_CNT, 32'h0);
    u_apb.write(BL2_REG_CE_CNT, 32'h0);
    for (int u = 0; u < 16; u++) u_apb.write(unit_cnt_addr(u), 32'h0);
  endtask

  // Every unit counter other than the ones named holds the given count.
  task automatic expect_unit_counts(string when, int counts[16]);
    for (int u = 0; u < 16; u++)
      expect_reg($sformatf("UNIT_CNT[%0d] %s", u, when), unit_cnt_addr(u), 32'(counts[u]));
  endtask

  // The first-error log against its expected unit, code and overflow bit. The bits that
  // LOG_STATUS does not list must read 0.
  task automatic expect_log(string when, int unit, int code, bit overflow, int fatal = 0);
    logic [31:0] value;
    logic [31:0] listed = (32'h1 << BL2_LOG_VALID_BIT) | (32'h1 << BL2_LOG_FATAL_BIT) |
                          (32'h1 << BL2_LOG_OVERFLOW_BIT) | (32'hF << BL2_LOG_UNIT_LSB) |
                          (32'hFF << BL2_LOG_CODE_LSB);
    u_apb.read(BL2_REG_LOG_STATUS, value);
    if ((value & ~listed) != 0)
      tb_fail("test", $sformatf("LOG_STATUS %s is 0x%08h, with bits that the register does not list set", when, value));
    if (!value[BL2_LOG_VALID_BIT] || value[BL2_LOG_FATAL_BIT] != 1'(fatal) ||
        value[BL2_LOG_OVERFLOW_BIT] != overflow || value[BL2_LOG_UNIT_LSB +: 4] != 4'(unit) ||
        (code >= 0 && value[BL2_LOG_CODE_LSB +: 8] != 8'(code)))
      tb_fail("test", $sformatf("LOG_STATUS %s is 0x%08h: valid %0d fatal %0d overflow %0d unit %0d code 0x%0h, expected valid 1 fatal %0d overflow %0d unit %0d code %s",
                                when, value, value[BL2_LOG_VALID_BIT], value[BL2_LOG_FATAL_BIT],
                                value[BL2_LOG_OVERFLOW_BIT], value[BL2_LOG_UNIT_LSB +: 4],
                                value[BL2_LOG_CODE_LSB +: 8], fatal, overflow, unit,
                                code >= 0 ? $sformatf("0x%0h", code) : "any"));
  endtask

  task automatic expect_log_addr(string when, logic [47:0] addr);
    expect_reg($sformatf("LOG_ADDR_L %s", when), BL2_REG_LOG_ADDR_L, addr[31:0]);
    expect_reg($sformatf("LOG_ADDR_H %s", when), BL2_REG_LOG_ADDR_H, 32'(addr[47:32]));
  endtask

  // Core interface syndrome: command, tag, core and the no-answer bit.
  task automatic expect_cif_synd(string when, logic [3:0] cmd, int tag, int core, bit no_answer);
    expect_reg($sformatf("LOG_SYND %s", when), BL2_REG_LOG_SYND,
               {16'h0, no_answer, 1'b0, 4'(core), 6'(tag), cmd});
  endtask

  task automatic expect_irq(string when, bit error, bit fatal);
    repeat (4) @(posedge clk);
    if (irq_error !== error || irq_fatal !== fatal)
      tb_fail("test", $sformatf("irq_error %b irq_fatal %b %s, expected %b %b", irq_error, irq_fatal, when, error, fatal));
  endtask

  // REGISTER MAP
  // The block is reset again without configuration, so that every register starts from
  // its reset value. Patterns are written to all registers first and read back after, so
  // that a decode fault that aliases two offsets is seen. The specification's register
  // section says that bits not listed read 0 and ignore writes, so every read is compared
  // whole: written fields take the pattern, every other bit keeps its reset value (0 where
  // the table lists no field).
  task automatic test_regs_map();
    logic [11:0] undefined[$] = '{12'h038, 12'h03C, 12'h09C, 12'h0B0, 12'h0FC, 12'h140, 12'h144,
                                  12'h200, 12'h800, 12'hFFC};
    logic [31:0] status_reset;
    logic [31:0] value;
    reset_block(1'b0);
    build_reg_table();

    // reset values
    status_reset = (32'h1 << BL2_STATUS_INIT_DONE_BIT) | (32'(die_id) << BL2_STATUS_DIE_LSB);
    expect_reg("STATUS after reset", BL2_REG_STATUS, status_reset);
    expect_reg("CTRL after reset", BL2_REG_CTRL, 32'h0);
    foreach (reg_table[i]) expect_reg($sformatf("%s after reset", reg_table[i].name), reg_table[i].addr, reg_table[i].reset);
    expect_irq("after reset", 1'b0, 1'b0);

    // patterns through every register, block disabled
    for (int p = 0; p < 5; p++) begin
      foreach (reg_table[i])
        if (reg_table[i].name == "RSV_WAYS")
          rsv_ways_write($sformatf("pattern %0d", p), reg_pattern(reg_table[i], p), p == 0);
        else
          u_apb.write(reg_table[i].addr, reg_pattern(reg_table[i], p));
      foreach (reg_table[i]) begin
        logic [31:0] expected = reg_table[i].fields == 0 ? reg_table[i].reset
                                                         : reg_expected(reg_table[i], reg_pattern(reg_table[i], p));
        expect_reg($sformatf("%s after pattern %0d", reg_table[i].name, p), reg_table[i].addr,
                   expected & ~reg_reads_zero(reg_table[i]));
      end
      expect_reg($sformatf("STATUS after pattern %0d", p), BL2_REG_STATUS, status_reset);
      expect_irq($sformatf("after pattern %0d with nothing logged", p), 1'b0, 1'b0);
    end
    foreach (reg_table[i])
      if (reg_table[i].name == "RSV_WAYS") rsv_ways_write("back to reset", reg_table[i].reset[15:0]);
      else if (reg_table[i].fields != 0) u_apb.write(reg_table[i].addr, reg_table[i].reset);

    // A write that changes no bit of RSV_WAYS ends its walk at once. The specification gives
    // no cycle for this, so RSV_BUSY must fall well before a walk of a single way could end
    // (5 x SETS cycles), and a write after that must be taken.
    begin
      longint start;
      u_apb.write(BL2_REG_RSV_WAYS, 32'h0);
      start = cycle;
      do u_apb.read(BL2_REG_STATUS, value);
      while (value[BL2_STATUS_RSV_BUSY_BIT] && cycle - start < 5 * SETS);
      if (value[BL2_STATUS_RSV_BUSY_BIT] || cycle - start > 5 * SETS / 4)
        tb_fail("test", $sformatf("STATUS.RSV_BUSY high for %0d cycles after an RSV_WAYS write that changed nothing",
                                  cycle - start));
      expect_reg("STATUS after an RSV_WAYS write that changes nothing", BL2_REG_STATUS, status_reset);
      expect_access("second RSV_WAYS write that changes nothing", 1'b1, BL2_REG_RSV_WAYS, 32'h0, 1'b0);
    end

    // byte strobes
    u_apb.write(BL2_REG_TO_XI, 32'h0000_1234);
    u_apb.write_strobe = 4'b0001;
    u_apb.write(BL2_REG_TO_XI, 32'hFFFF_FFCD);
    expect_reg("TO_XI after a byte 0 write", BL2_REG_TO_XI, 32'h0000_12CD);
    u_apb.write_strobe = 4'b0010;
    u_apb.write(BL2_REG_TO_XI, 32'hFFFF_56FF);
    expect_reg("TO_XI after a byte 1 write", BL2_REG_TO_XI, 32'h0000_56CD);
    u_apb.write_strobe = 4'b1000;
    u_apb.write(BL2_REG_LIMITS, 32'h7700_0000);
    expect_reg("LIMITS after a byte 3 write", BL2_REG_LIMITS, 32'h7710_1040);
    u_apb.write_strobe = 4'b0000;
    u_apb.write(BL2_REG_LIMITS, 32'h0000_0000);
    expect_reg("LIMITS after a write with no strobe", BL2_REG_LIMITS, 32'h7710_1040);
    u_apb.write_strobe = 4'b1111;
    u_apb.write(BL2_REG_TO_XI, 32'd512);
    u_apb.write(BL2_REG_LIMITS, 32'h0410_1040);

    // read-only registers ignore writes and answer without PSLVERR
    foreach (reg_table[i])
      if (reg_table[i].fields == 0) begin
        expect_access($sformatf("write to read-only %s", reg_table[i].name), 1'b1, reg_table[i].addr, 32'hFFFF_FFFF, 1'b0);
        expect_reg($sformatf("%s after a write", reg_table[i].name), reg_table[i].addr, reg_table[i].reset);
      end
    expect_access("write to read-only STATUS", 1'b1, BL2_REG_STATUS, 32'hFFFF_FFFF, 1'b0);
    expect_reg("STATUS after a write", BL2_REG_STATUS, status_reset);
    expect_access("write to INT_STATUS", 1'b1, BL2_REG_INT_STATUS, 32'h3, 1'b0);
    expect_access("write to INT_CLEAR", 1'b1, BL2_REG_INT_CLEAR, 32'h3, 1'b0);

    // CTRL.PART_CLR and the unlisted CTRL bits read 0
    u_apb.write(BL2_REG_CTRL, 32'h1 << BL2_CTRL_PART_CLR_BIT);
    expect_reg("CTRL after PART_CLR", BL2_REG_CTRL, 32'h0);
    u_apb.write(BL2_REG_CTRL, ~((32'h1 << BL2_CTRL_ENABLE_BIT) | (32'h1 << BL2_CTRL_PART_CLR_BIT)));
    expect_reg("CTRL after a write of its unlisted bits", BL2_REG_CTRL, 32'h0);
    expect_reg("STATUS after a write of the unlisted CTRL bits", BL2_REG_STATUS, status_reset);

    // undefined addresses
    foreach (undefined[i]) begin
      expect_access("undefined address", 1'b0, undefined[i], 32'h0, 1'b1);
      expect_access("undefined address", 1'b1, undefined[i], 32'hFFFF_FFFF, 1'b1);
    end
    foreach (reg_table[i]) expect_reg($sformatf("%s after undefined accesses", reg_table[i].name), reg_table[i].addr, reg_table[i].reset);

    // "disabled" registers refuse writes while the block is enabled
    configure_block();
    expect_reg("CTRL enabled", BL2_REG_CTRL, 32'h1, 32'h3);
    expect_reg("STATUS enabled", BL2_REG_STATUS, status_reset | (32'h1 << BL2_STATUS_ENABLE_BIT));
    foreach (reg_table[i])
      if (reg_table[i].disabled) begin
        logic [31:0] previous;
        u_apb.read(reg_table[i].addr, previous);
        expect_access($sformatf("write to %s while enabled", reg_table[i].name), 1'b1, reg_table[i].addr,
                      ~previous & reg_table[i].fields, 1'b1);
        expect_reg($sformatf("%s after a refused write", reg_table[i].name), reg_table[i].addr, previous);
      end else if (reg_table[i].name == "TO_XI" || reg_table[i].name == "CORE_CAP" || reg_table[i].name == "ERR_CNT" ||
                   reg_table[i].name == "SCRUB" || reg_table[i].name == "LOG_OVF_CNT" || reg_table[i].name == "CE_CNT") begin
        expect_access($sformatf("write to %s while enabled", reg_table[i].name), 1'b1, reg_table[i].addr,
                      reg_table[i].reset, 1'b0);
      end

    // RSV_WAYS and DEL_CTRL without START are written while enabled
    rsv_ways_write("block enabled", 16'h0003, 1'b1);
    expect_reg("RSV_WAYS written while enabled", BL2_REG_RSV_WAYS, 32'h0003);
    rsv_ways_write("block enabled, back to 0", 16'h0000);
    expect_access("DEL_CTRL without START while enabled", 1'b1, BL2_REG_DEL_CTRL, 32'h0002_0A5C, 1'b0);
    expect_reg("DEL_CTRL after a write without START", BL2_REG_DEL_CTRL, 32'h0002_0A5C, 32'h8003_FFFF);
    expect_reg("STATUS after a DEL_CTRL write without START", BL2_REG_STATUS,
               status_reset | (32'h1 << BL2_STATUS_ENABLE_BIT));
    u_apb.write(BL2_REG_DEL_CTRL, 32'h0);

    // disabled again, HOME takes a write
    u_apb.write(BL2_REG_CTRL, 32'h0);
    u_apb.read(BL2_REG_STATUS, value);
    expect_equal("STATUS.ENABLE after disable", value[BL2_STATUS_ENABLE_BIT], 0);
    u_apb.write(BL2_REG_HOME, 32'h0000_E41F);
    expect_reg("HOME written while disabled", BL2_REG_HOME, 32'h0000_E41F, 32'h0000_FF3F);
    configure_block();
    test_smoke();
    expect_irq("at the end", 1'b0, 1'b0);
  endtask

  // COUNTERS, LOG AND INTERRUPTS
  // Each event is caused on its own, and the log, the counters and the interrupt pins are
  // read after it. Expected values are the event codes and syndrome layout of the
  // specification, and the address and tag that the core model sent.
  task automatic test_counters();
    line_t line = make_line(1, 36, 1);
    line_t owned = make_line(2, 36, 2);
    int counts[16] = '{default: 0};
    core_op_t result;
    logic [31:0] value;

    clear_events();
    u_apb.write(BL2_REG_INT_ENABLE, 32'h0);
    expect_reg("INT_STATUS cleared", BL2_REG_INT_STATUS, 32'h0);
    expect_irq("with nothing logged", 1'b0, 1'b0);

    // undefined command: first event
    core_wait(2, core_post(2, 4'd11, line, 1'b0, '0, '0, ILL_CMD), result);
    expect_equal("undefined command status", result.status, ST_ERROR);
    counts[BL2_UNIT_CIF]++;
    expect_log("after an undefined command", BL2_UNIT_CIF, 1, 1'b0);
    expect_log_addr("after an undefined command", result.addr);
    expect_cif_synd("after an undefined command", 4'd11, result.tag, 2, 1'b0);
    expect_reg("INT_STATUS after an error event", BL2_REG_INT_STATUS, 32'h1 << BL2_INT_ERROR_BIT);
    expect_reg("ERR_CNT after one event", BL2_REG_ERR_CNT, 32'd1);
    expect_reg("FATAL_CNT after one error event", BL2_REG_FATAL_CNT, 32'd0);
    expect_reg("LOG_OVF_CNT after the first event", BL2_REG_LOG_OVF_CNT, 32'd0);
    expect_unit_counts("after one event", counts);
    expect_irq("with the error interrupt disabled", 1'b0, 1'b0);

    // interrupt enables
    u_apb.write(BL2_REG_INT_ENABLE, 32'h1 << BL2_INT_ERROR_BIT);
    expect_irq("with the error interrupt enabled", 1'b1, 1'b0);
    u_apb.write(BL2_REG_INT_ENABLE, 32'h1 << BL2_INT_FATAL_BIT);
    expect_irq("with only the fatal interrupt enabled", 1'b0, 1'b0);
    u_apb.write(BL2_REG_INT_ENABLE, 32'h3);
    expect_irq("with both interrupts enabled", 1'b1, 1'b0);

    // a second event sets OVERFLOW and leaves the first in the log
    core_illegal_addr(3, {ADDR_HI_LINE + 42'd9, 6'b0});
    core_expect(3, CMD_FETCH_RO, line, ST_ERROR, 1'b0, '0, '0, ILL_RANGE);
    counts[BL2_UNIT_CIF]++;
    expect_log("after a second event", BL2_UNIT_CIF, 1, 1'b1);
    expect_log_addr("after a second event", result.addr);
    expect_cif_synd("after a second event", 4'd11, result.tag, 2, 1'b0);
    expect_reg("LOG_OVF_CNT after a second event", BL2_REG_LOG_OVF_CNT, 32'd1);

    // a store from a core that is not the owner, counted by the pipe
    core_expect(5, CMD_FETCH_EX, owned, ST_GRANT_EX);
    core_expect(4, CMD_STORE, owned, ST_ERROR, 1'b1, 32'hff, '1);
    counts[BL2_UNIT_PIPE]++;

    // a store with an empty mask from the owner
    core_expect(5, CMD_STORE, owned, ST_ERROR, 1'b0, 32'h0, '1, ILL_MASK);
    counts[BL2_UNIT_CIF]++;
    expect_reg("ERR_CNT after four events", BL2_REG_ERR_CNT, 32'd4);
    expect_reg("LOG_OVF_CNT after four events", BL2_REG_LOG_OVF_CNT, 32'd3);
    expect_unit_counts("after four events", counts);

    // INT_CLEAR and the write-1-to-clear of the log
    u_apb.write(BL2_REG_INT_CLEAR, 32'h1 << BL2_INT_ERROR_BIT);
    expect_reg("INT_STATUS after INT_CLEAR", BL2_REG_INT_STATUS, 32'h0);
    expect_irq("after INT_CLEAR", 1'b0, 1'b0);
    u_apb.write(BL2_REG_LOG_STATUS, 32'h0);
    expect_log("after writing 0 to LOG_STATUS", BL2_UNIT_CIF, 1, 1'b1);
    u_apb.write(BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
    expect_reg("LOG_STATUS after clear", BL2_REG_LOG_STATUS, 32'h0, 32'h7);

    // the next event is logged afresh, by the pipe, with the store's address
    begin
      core_op_t store;
      core_wait(6, core_post(6, CMD_STORE, owned, 1'b1, 32'h0000_ff00, '1), store);
      expect_equal("second non-owner store status", store.status, ST_ERROR);
      counts[BL2_UNIT_PIPE]++;
      expect_log("after a non-owner store", BL2_UNIT_PIPE, 8'h12, 1'b0);
      expect_log_addr("after a non-owner store", {store.line, 6'b0});
      expect_reg("LOG_SYND after a non-owner store", BL2_REG_LOG_SYND, 32'h0);
    end
    expect_reg("LOG_OVF_CNT after an event into a cleared log", BL2_REG_LOG_OVF_CNT, 32'd3);
    expect_reg("INT_STATUS after a new event", BL2_REG_INT_STATUS, 32'h1 << BL2_INT_ERROR_BIT);
    expect_irq("after a new event", 1'b1, 1'b0);

    expect_reg("ERR_CNT after five events", BL2_REG_ERR_CNT, 32'd5);
    expect_unit_counts("after five events", counts);

    // counters saturate and take written values
    u_apb.write(BL2_REG_ERR_CNT, 32'hFFFF_FFFF);
    u_apb.write(unit_cnt_addr(BL2_UNIT_CIF), 32'hFFFF_FFFF);
    u_apb.write(BL2_REG_LOG_OVF_CNT, 32'hFFFF_FFFF);
    u_apb.write(BL2_REG_CE_CNT, 32'h0000_0123);
    core_expect(2, 4'd13, line, ST_ERROR, 1'b0, '0, '0, ILL_CMD);
    expect_reg("ERR_CNT saturated", BL2_REG_ERR_CNT, 32'hFFFF_FFFF);
    expect_reg("UNIT_CNT[0] saturated", unit_cnt_addr(BL2_UNIT_CIF), 32'hFFFF_FFFF);
    expect_reg("LOG_OVF_CNT saturated", BL2_REG_LOG_OVF_CNT, 32'hFFFF_FFFF);
    u_apb.write(BL2_REG_ERR_CNT, 32'd5);
    u_apb.write(BL2_REG_LOG_OVF_CNT, 32'd7);
    expect_reg("ERR_CNT written", BL2_REG_ERR_CNT, 32'd5);
    expect_reg("LOG_OVF_CNT written", BL2_REG_LOG_OVF_CNT, 32'd7);
    core_expect(2, 4'd14, line, ST_ERROR, 1'b0, '0, '0, ILL_CMD);
    expect_reg("ERR_CNT counting on from a written value", BL2_REG_ERR_CNT, 32'd6);
    expect_reg("LOG_OVF_CNT counting on from a written value", BL2_REG_LOG_OVF_CNT, 32'd8);

    // none of these events is a corrected one
    expect_reg("CE_CNT after uncorrected events only", BL2_REG_CE_CNT, 32'h0000_0123);

    // no fatal event was caused, so the fatal side stays quiet
    u_apb.read(BL2_REG_INT_STATUS, value);
    expect_equal("INT_STATUS.FATAL", value[BL2_INT_FATAL_BIT], 0);
    expect_reg("FATAL_CNT at the end", BL2_REG_FATAL_CNT, 32'd0);
    expect_irq("at the end", 1'b1, 1'b0);
    u_apb.write(BL2_REG_INT_ENABLE, 32'h0);
    expect_irq("with the interrupts disabled again", 1'b0, 1'b0);
  endtask

  // OFFSETS THAT ARE NOT REGISTER OFFSETS
  // Only word offsets are listed in the register tables, so a byte offset inside a word is
  // an undefined address and must answer PSLVERR, read 0 and write nothing.
  task automatic test_regs_offset();
    logic [11:0] offsets[$] = '{12'h001, 12'h042, 12'h103};
    reset_block(1'b0);
    build_reg_table();
    foreach (offsets[i]) begin
      expect_access("offset inside a register word", 1'b0, offsets[i], 32'h0, 1'b1);
      expect_access("offset inside a register word", 1'b1, offsets[i], 32'h0000_0001, 1'b1);
    end
    foreach (reg_table[i]) expect_reg($sformatf("%s after the accesses", reg_table[i].name), reg_table[i].addr, reg_table[i].reset);
    configure_block();
  endtask

  // ACKNOWLEDGMENT EVENTS
  // An acknowledgment with no outstanding XI is dropped and logged by the core interface,
  // with the XI id, the core and bit 15, because no ERROR response is sent for it.
  task automatic test_ack_log();
    int counts[16] = '{default: 0};
    clear_events();
    `BL2_CORE(7, send_stray_ack(6'd23))
    repeat (6) @(posedge clk);
    counts[BL2_UNIT_CIF]++;
    expect_log("after a stray acknowledgment", BL2_UNIT_CIF, 8, 1'b0);
    expect_reg("LOG_SYND after a stray acknowledgment", BL2_REG_LOG_SYND, {16'h0, 1'b1, 1'b0, 4'd7, 4'd0, 6'd23}, 32'h0000_FC3F);
    expect_reg("ERR_CNT after a stray acknowledgment", BL2_REG_ERR_CNT, 32'd1);
    expect_unit_counts("after a stray acknowledgment", counts);
    core_expect(7, CMD_FETCH_RO, make_line(3, 36, 3), ST_GRANT_RO);
  endtask

  // FETCH TAG REUSE
  // Core 0 sends a fetch with the tag of its own outstanding miss. The second fetch is
  // illegal: answered ERROR, logged by the core interface, no state changed, and the
  // outstanding miss completes. Round 0 reuses the tag for another line, round 1 for the
  // same line.
  task automatic test_tag_reuse();
    for (int round = 0; round < 2; round++) begin
      line_t line = make_line(2, 37, 1 + round);
      line_t other = round == 0 ? make_line(2, 37, 5) : line;
      int tickets[2];
      core_op_t first;
      core_op_t reuse;
      logic [31:0] errors;
      logic [31:0] cif_events;
      int unsigned reads;
      int xi_before;

      u_apb.write(BL2_REG_LOG_STATUS, 32'h1 << BL2_LOG_VALID_BIT);
      u_apb.read(BL2_REG_ERR_CNT, errors);
      u_apb.read(unit_cnt_addr(BL2_UNIT_CIF), cif_events);
      reads = u_mem.n_reads;
      tickets[0] = core_post(0, CMD_FETCH_RO, line);
      tickets[1] = core_post(0, CMD_FETCH_EX, other, 1'b0, '0, '0, ILL_TAG);
      core_wait(0, tickets[1], reuse);
      core_wait(0, tickets[0], first);
      if (reuse.tag != first.tag || reuse.t_sent <= first.t_sent || reuse.t_sent >= first.t_done)
        tb_fail("test", $sformatf("round %0d: the second fetch (tag %0d, sent %0d) did not reuse the tag of the outstanding one (tag %0d, %0d to %0d)",
                                  round, reuse.tag, reuse.t_sent, first.tag, first.t_sent, first.t_done));
      expect_equal($sformatf("round %0d reused fetch status", round), reuse.status, ST_ERROR);
      expect_equal($sformatf("round %0d outstanding fetch status", round), first.status, ST_GRANT_RO);
      expect_hold(0, line, HOLD_RO);
      expect_equal($sformatf("round %0d memory reads", round), u_mem.n_reads - reads, 1);

      expect_log($sformatf("round %0d after a reused tag", round), BL2_UNIT_CIF, -1, 1'b0);
      expect_cif_synd($sformatf("round %0d after a reused tag", round), CMD_FETCH_EX, reuse.tag, 0, 1'b0);
      expect_log_addr($sformatf("round %0d after a reused tag", round), reuse.addr);
      expect_reg($sformatf("round %0d ERR_CNT", round), BL2_REG_ERR_CNT, errors + 1);
      expect_reg($sformatf("round %0d UNIT_CNT[0]", round), unit_cnt_addr(BL2_UNIT_CIF), cif_events + 1);

      // no state changed: round 0's line was not allocated and core 0 holds no copy of it,
      // round 1's line is read-only at core 0 and one XI takes it
      xi_before = core_xi_count(0, other);
      reads = u_mem.n_reads;
      core_expect(5, CMD_FETCH_EX, other, ST_GRANT_EX);
      expect_equal($sformatf("round %0d XIs to core 0", round), core_xi_count(0, other) - xi_before, round);
      expect_equal($sformatf("round %0d memory reads of the second line", round), u_mem.n_reads - reads, round == 0);
      expect_hold(0, other, HOLD_NONE);
    end
  endtask

  // XI TIME-OUT BLAME
  // Six cores hold a line read-only and core 6 asks for it exclusive. Some cores never
  // acknowledge, one acknowledges late but well inside three quarters of TO_XI. Exactly the
  // silent cores must be fenced, each with its own event, and the rest keep working.
  localparam int BLAME_TO_XI = 400;

  // The id of the last XI each core accepted, with its line, for the XI event syndrome
  logic [BL2_XI_ID_W-1:0] xi_taken_id[CORES];
  line_t                  xi_taken_line[CORES];

  always @(posedge clk)
    for (int c = 0; c < CORES; c++)
      if (core_xi_valid[c] && core_xi_ready[c]) begin
        xi_taken_id[c] <= core_xi_id[c*BL2_XI_ID_W +: BL2_XI_ID_W];
        xi_taken_line[c] <= core_xi_line[c*BL2_LINE_W +: BL2_LINE_W];
      end

  task automatic xi_blame_round(int round, line_t line, logic [15:0] silent, int slow_core, int slow_delay);
    int xi_before[CORES];
    int ticket;
    longint start;
    core_op_t result;
    logic [31:0] fence;
    int fenced_count = $countones(silent);
    int counts[16] = '{default: 0};

    clear_events();
    for (int c = 0; c < 6; c++) core_expect(c, CMD_FETCH_RO, line, ST_GRANT_RO);
    wait_all_idle();
    for (int c = 0; c < 6; c++) begin
      xi_before[c] = core_xi_count(c, line);
      if (silent[c]) core_holds(c, 1'b0, 1'b0, 1'b1);
    end
    core_knobs(slow_core, 100, 100, slow_delay);
    start = cycle;
    ticket = core_post(6, CMD_FETCH_EX, line);

    // nothing fenced before three quarters of the time-out, then exactly the silent cores
    while (cycle < start + 3 * BLAME_TO_XI / 4 - 20) @(posedge clk);
    u_apb.read(BL2_REG_FENCE, fence);
    if (fence != 0) tb_fail("test", $sformatf("round %0d: FENCE is 0x%04h %0d cycles after the request, before TO_XI can expire",
                                              round, fence, cycle - start));
    while (cycle < start + BLAME_TO_XI + 100) @(posedge clk);
    u_apb.read(BL2_REG_FENCE, fence);
    if (fence != 32'(silent))
      tb_fail("test", $sformatf("round %0d: FENCE is 0x%04h one time-out after the request, expected 0x%04h (the cores that never acknowledged)",
                                round, fence, silent));
    core_wait(6, ticket, result);
    expect_equal($sformatf("round %0d FETCH_EX status", round), result.status, ST_GRANT_EX);
    for (int c = 0; c < 6; c++) begin
      expect_equal($sformatf("round %0d XIs to core %0d", round, c), core_xi_count(c, line) - xi_before[c], 1);
      expect_hold(c, line, HOLD_NONE);
    end

    counts[BL2_UNIT_XI] = fenced_count;
    expect_log($sformatf("round %0d after the time-out", round), BL2_UNIT_XI, 1, fenced_count > 1);
    expect_log_addr($sformatf("round %0d after the time-out", round), {line, 6'b0});
    expect_reg($sformatf("round %0d LOG_OVF_CNT after the time-out", round), BL2_REG_LOG_OVF_CNT, 32'(fenced_count - 1));

    // Cores are reported one per cycle in an order the specification leaves open, so the
    // syndrome is compared where a single core was fenced.
    if (fenced_count == 1) begin
      int fenced_core = 0;
      for (int c = 0; c < 6; c++) if (silent[c]) fenced_core = c;
      if (xi_taken_line[fenced_core] != line)
        tb_fail("test", $sformatf("round %0d: the last XI core %0d took was for %s, not the line", round, fenced_core,
                                  bl2_ref_model::lname(xi_taken_line[fenced_core])));
      expect_reg($sformatf("round %0d LOG_SYND after the time-out", round), BL2_REG_LOG_SYND,
                 {16'h0, 4'(fenced_core), 8'h0, xi_taken_id[fenced_core][3:0]});
    end
    expect_reg($sformatf("round %0d ERR_CNT", round), BL2_REG_ERR_CNT, 32'(fenced_count));
    expect_unit_counts($sformatf("round %0d after the time-out", round), counts);

    // the live cores keep working, the new owner stores, a fenced core is refused
    core_expect(6, CMD_STORE, line, ST_DONE, 1'b0, 32'h0f0f_0f0f, {8{$urandom}});
    core_expect(slow_core, CMD_FETCH_RO, make_line(0, 38, 10 + round), ST_GRANT_RO);
    for (int c = 0; c < 6; c++)
      if (silent[c]) begin
        core_expect(c, CMD_FETCH_RO, make_line(0, 38, 20 + c), ST_ERROR, 1'b0, '0, '0, ILL_FENCED);
        counts[BL2_UNIT_CIF]++;
        break;
      end

    // late acknowledgments from fenced cores are dropped and logged
    for (int c = 0; c < 6; c++)
      if (silent[c]) begin
        core_holds(c, 1'b0, 1'b0, 1'b0);
        counts[BL2_UNIT_CIF]++;
      end
    core_knobs(slow_core, 100, 100, 1);
    wait_all_idle();
    expect_unit_counts($sformatf("round %0d at the end", round), counts);
    expect_reg($sformatf("round %0d FENCE at the end", round), BL2_REG_FENCE, 32'(silent));

    // the fenced cores hold no lines, so software may clear the fence
    u_apb.write(BL2_REG_FENCE, 32'h0);
    for (int c = 0; c < 6; c++)
      if (silent[c]) core_expect(c, CMD_FETCH_RO, line, ST_GRANT_RO);
  endtask

  task automatic test_xi_blame();
    u_apb.write(BL2_REG_TO_XI, 32'(BLAME_TO_XI));
    xi_blame_round(0, make_line(3, 38, 1), 16'b01_0100, 0, 150);
    xi_blame_round(1, make_line(3, 38, 2), 16'b10_0000, 1, 240);
    u_apb.write(BL2_REG_TO_XI, 32'd512);
  endtask

  // RESET AND THE FIRST CYCLES AFTER IT
  // Traffic with illegal requests is cut by a block reset. Register values must return to
  // reset, the register port must wait for its synchronizer, and nothing may be accepted or
  // sent during the init sweep. Requests on every core and on the DMA port are presented
  // during the sweep and must be taken in the cycle the ports open. The block is enabled
  // only later, and until then no request may be served or have its credit returned.
  localparam int HOLD_DISABLED = 120;

  logic [CORES-1:0] ready_previous;   // core_req_ready one edge earlier

  always @(posedge clk) ready_previous <= core_req_ready;

  task automatic test_reset_open();
    int core_tickets[CORES];
    int dma_ops[2];
    logic [31:0] value;
    int unsigned reads;
    int open_edge = -1;
    int apb_edge = -1;
    bit sweep_done = 0;

    u_apb.write(BL2_REG_TO_XI, 32'd1000);
    u_apb.write(BL2_REG_CORE_CAP, 32'd5);
    start_random_traffic(48);
    repeat (1200) @(posedge clk);
    u_apb.read(BL2_REG_ERR_CNT, value);
    if (value == 0) tb_fail("test", "the traffic before the reset logged no event, so the counter reset is not shown");

    @(negedge clk);
    rst_n = 1'b0;
    bl2_ref_model::block_reset();
    repeat (6) @(posedge clk);
    u_mem.ar_ready_pct = 100;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    u_mem.r_valid_pct = 100;
    u_mem.b_valid_pct = 100;
    for (int p = 0; p < AXIS_PORTS; p++) dma_knobs(p, 100, 100, 100);
    all_knobs(100, 100, 1);
    @(negedge clk);
    rst_n = 1'b1;

    fork
      // register access started in the first cycle after reset
      begin
        logic [31:0] id;
        logic slverr;
        u_apb.no_wait_states = 0;
        u_apb.access(1'b0, BL2_REG_ID, 32'h0, id, slverr);
        u_apb.no_wait_states = 1;
        expect_equal("ID read in the first cycle after reset", id, 32'h424C_3200);
        expect_equal("PSLVERR of that read", slverr, 0);

        // STATUS.INIT_DONE read back to back across the opening. A read may show the value
        // of its setup cycle, so it must match the core ports at its last edge or the one before.
        for (int reads_left = 100; reads_left > 0; reads_left--) begin
          logic [31:0] status;
          logic ready_now;
          logic ready_before;
          u_apb.read(BL2_REG_STATUS, status);
          ready_now = core_req_ready[0];
          ready_before = ready_previous[0];
          if (status[BL2_STATUS_INIT_DONE_BIT] != ready_now && status[BL2_STATUS_INIT_DONE_BIT] != ready_before)
            tb_fail("test", $sformatf("STATUS.INIT_DONE reads %0d while the core ports were %0d and then %0d",
                                      status[BL2_STATUS_INIT_DONE_BIT], ready_before, ready_now));
          if (status[BL2_STATUS_INIT_DONE_BIT]) break;
        end
      end

      // edge by edge from the rise of rst_n until the ports open
      begin
        int edge_count = 0;
        while (!sweep_done) begin
          @(posedge clk);
          edge_count++;
          if (apb_psel && apb_penable && apb_pready && apb_edge < 0) apb_edge = edge_count;
          if (core_req_ready != '0) begin
            open_edge = edge_count;
            if (core_req_ready != '1)
              tb_fail("test", $sformatf("core ports open unevenly, ready 0x%04h", core_req_ready));
            if (core_req_valid != '1)
              tb_fail("test", $sformatf("requests presented during the sweep not all taken when the ports open, valid 0x%04h", core_req_valid));
            if (!(s_axi_arvalid[0] && s_axi_arready[0]) || !(s_axi_awvalid[0] && s_axi_awready[0]))
              tb_fail("test", $sformatf("DMA addresses presented during the sweep not taken when the ports open (ar %b/%b, aw %b/%b)",
                                        s_axi_arvalid[0], s_axi_arready[0], s_axi_awvalid[0], s_axi_awready[0]));
            sweep_done = 1;
          end else begin
            if (s_axi_arready != '0 || s_axi_awready != '0 || s_axi_wready != '0)
              tb_fail("test", $sformatf("DMA port ready during the init sweep, edge %0d", edge_count));
            if (core_xi_valid != '0 || core_rsp_valid != '0 || core_crd_fetch != '0 || core_crd_store != '0)
              tb_fail("test", $sformatf("core port active during the init sweep, edge %0d", edge_count));
            if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)
              tb_fail("test", $sformatf("memory access during the init sweep, edge %0d", edge_count));
`ifndef BL2_TB_UP
            if (lnk_tx_r1_valid != '0 || lnk_tx_r2_valid != '0)
              tb_fail("test", $sformatf("link flit sent during the init sweep, edge %0d", edge_count));
`endif
            if (edge_count > 2 * SETS + 1) begin
              tb_fail("test", $sformatf("ports still closed %0d cycles after reset", edge_count));
              sweep_done = 1;
            end
          end
        end
      end

      // requests presented while the ports are closed
      begin
        repeat (8) @(posedge clk);
        for (int c = 0; c < CORES; c++) core_tickets[c] = core_post(c, CMD_FETCH_RO, make_line(c % SLICES, 61, 1 + c));
        dma_ops[0] = dma_post_read(0, make_line(0, 62, 1), 8'd1);
        dma_ops[1] = dma_post_write(0, make_line(1, 62, 1), random_line_data(), '1, 8'd2);
      end
    join

    // the register port opens at the third edge, so the first access completes at the fourth
    if (apb_edge != 4)
      tb_fail("test", $sformatf("first register access after reset completed at edge %0d, expected 4 (PREADY rises at the third edge)", apb_edge));

    // registers are back at their reset values, STATUS shows the ports open and the block disabled
    reads = u_mem.n_reads;
    build_reg_table();
    foreach (reg_table[i]) expect_reg($sformatf("%s after the reset", reg_table[i].name), reg_table[i].addr, reg_table[i].reset);
    expect_reg("STATUS after the sweep", BL2_REG_STATUS, (32'h1 << BL2_STATUS_INIT_DONE_BIT) | (32'(die_id) << BL2_STATUS_DIE_LSB));
    expect_reg("CTRL after the reset", BL2_REG_CTRL, 32'h0);

    // nothing is served while the block is disabled
    for (int i = 0; i < HOLD_DISABLED; i++) begin
      @(posedge clk);
      if (core_rsp_valid != '0 || core_crd_fetch != '0 || core_xi_valid != '0 || s_axi_rvalid != '0 || s_axi_bvalid != '0 ||
          m_axi_arvalid || m_axi_awvalid) begin
        tb_fail("test", "a request was served or its credit returned while the block was disabled");
        break;
      end
    end
    expect_equal("memory reads while disabled", u_mem.n_reads - reads, 0);

    // once enabled, every request presented during the sweep is served
    configure_block();
    for (int c = 0; c < CORES; c++) begin
      core_op_t result;
      core_wait(c, core_tickets[c], result);
      expect_equal($sformatf("core %0d fetch presented during the sweep", c), result.status, ST_GRANT_RO);
    end
    wait_all_idle();
    core_expect(0, CMD_FETCH_EX, make_line(1, 62, 1), ST_GRANT_EX);
    core_expect(0, CMD_STORE, make_line(1, 62, 1), ST_DONE, 1'b1, '1, {8{$urandom}});
    core_expect(1, CMD_FETCH_RO, make_line(1, 62, 1), ST_GRANT_RO);
    core_expect(2, CMD_FETCH_RO, make_line(0, 62, 1), ST_GRANT_RO);
  endtask
