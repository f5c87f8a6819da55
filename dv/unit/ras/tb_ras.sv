// Unit testbench of bl2_ras with an APB master, event sources and its own register model
module tb_ras;

  `include "bl2_defs.vh"
  `include "bl2_regs.vh"

  // PARAMETERS
  parameter int CORES = 4;
  parameter int SLICES = 2;
  parameter int LINKS = 3;
  parameter int EVT_PORTS = 8;
  parameter int WATCHDOG = 100000;

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_ras: watchdog expired at cycle %0d", cycle);
  end

  // DUT SIGNALS
  logic [1:0] die_id = 2'd2;
  logic init_done = 1'b0;
  logic [LINKS-1:0] lnk_up = '0;
  logic fab_partition = 1'b0;
  logic [LINKS-1:0] lnk_reinit = '0;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  logic [EVT_PORTS-1:0] evt_valid = '0;
  logic [EVT_PORTS*4-1:0] evt_unit = '0;
  logic [EVT_PORTS*8-1:0] evt_code = '0;
  logic [EVT_PORTS*48-1:0] evt_addr = '0;
  logic [EVT_PORTS*16-1:0] evt_syndrome = '0;
  logic [EVT_PORTS-1:0] evt_fatal = '0;
  logic [3:0] evt_lost_unit = '0;
  logic [3:0] evt_lost_n = '0;
  logic [SLICES-1:0] xi_timeout_valid = '0;
  logic [SLICES*4-1:0] xi_timeout_core = '0;
  wire ras_enable;
  wire [5:0] ras_home_shift;
  wire [7:0] ras_home_map;
  wire [41:0] ras_addr_lo;
  wire [42:0] ras_addr_hi;
  wire [41:0] ras_rsv_base;
  wire [42:0] ras_rsv_size;
  wire [42:0] ras_rsv_end;
  wire [15:0] ras_rsv_ways;
  wire [15:0] ras_to_xi;
  wire [15:0] ras_to_mem;
  wire [15:0] ras_to_presp;
  wire [15:0] ras_to_cresp;
  wire [15:0] ras_to_fresp;
  wire [15:0] ras_to_snp;
  wire [15:0] ras_to_link;
  wire [15:0] ras_to_fv;
  wire [7:0] ras_reject_limit;
  wire [7:0] ras_backoff;
  wire [7:0] ras_replay_limit;
  wire [15:0] ras_link_stall;
  wire [7:0] ras_query_limit;
  wire [5:0] ras_snp_credits;
  wire [5:0] ras_core_cap;
  wire [5:0] ras_pf_thresh;
  wire [LINKS-1:0] ras_link_en;
  wire [LINKS-1:0] ras_link_rst;
  wire [CORES-1:0] ras_core_fence;
  wire ras_partition_clr;
  wire ras_partition;
  wire irq_error;
  wire irq_fatal;
  logic [SLICES-1:0] slc_del_done = '0;
  logic [SLICES-1:0] slc_rsv_done = '0;
  wire [15:0] ras_scrub_gap;
  wire ras_del_start;
  wire [1:0] ras_del_slice;
  wire [11:0] ras_del_set;
  wire [3:0] ras_del_way;
  wire ras_rsv_start;
  wire [15:0] ras_rsv_old;

  bl2_ras #(
      .CORES(CORES),
      .SLICES(SLICES),
      .LINKS(LINKS),
      .EVT_PORTS(EVT_PORTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .die_id(die_id),
      .init_done(init_done),
      .lnk_up(lnk_up),
      .lnk_reinit(lnk_reinit),
      .fab_partition(fab_partition),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .evt_valid(evt_valid),
      .evt_unit(evt_unit),
      .evt_code(evt_code),
      .evt_addr(evt_addr),
      .evt_syndrome(evt_syndrome),
      .evt_fatal(evt_fatal),
      .evt_lost_unit(evt_lost_unit),
      .evt_lost_n(evt_lost_n),
      .xi_timeout_valid(xi_timeout_valid),
      .xi_timeout_core(xi_timeout_core),
      .slc_del_done(slc_del_done),
      .slc_rsv_done(slc_rsv_done),
      .ras_enable(ras_enable),
      .ras_home_shift(ras_home_shift),
      .ras_home_map(ras_home_map),
      .ras_addr_lo(ras_addr_lo),
      .ras_addr_hi(ras_addr_hi),
      .ras_rsv_base(ras_rsv_base),
      .ras_rsv_size(ras_rsv_size),
      .ras_rsv_end(ras_rsv_end),
      .ras_rsv_ways(ras_rsv_ways),
      .ras_to_xi(ras_to_xi),
      .ras_to_mem(ras_to_mem),
      .ras_to_presp(ras_to_presp),
      .ras_to_cresp(ras_to_cresp),
      .ras_to_fresp(ras_to_fresp),
      .ras_to_snp(ras_to_snp),
      .ras_to_link(ras_to_link),
      .ras_link_stall(ras_link_stall),
      .ras_to_fv(ras_to_fv),
      .ras_reject_limit(ras_reject_limit),
      .ras_backoff(ras_backoff),
      .ras_replay_limit(ras_replay_limit),
      .ras_query_limit(ras_query_limit),
      .ras_snp_credits(ras_snp_credits),
      .ras_core_cap(ras_core_cap),
      .ras_pf_thresh(ras_pf_thresh),
      .ras_link_en(ras_link_en),
      .ras_link_rst(ras_link_rst),
      .ras_core_fence(ras_core_fence),
      .ras_partition_clr(ras_partition_clr),
      .ras_partition(ras_partition),
      .ras_scrub_gap(ras_scrub_gap),
      .ras_del_start(ras_del_start),
      .ras_del_slice(ras_del_slice),
      .ras_del_set(ras_del_set),
      .ras_del_way(ras_del_way),
      .ras_rsv_start(ras_rsv_start),
      .ras_rsv_old(ras_rsv_old),
      .irq_error(irq_error),
      .irq_fatal(irq_fatal)
  );

  // REGISTER MODEL
  // Offsets, writable bits and reset values of the plain read-write registers.
  typedef struct {
    logic [11:0] offset;
    logic [31:0] writable;
    logic [31:0] reset;
    bit locked;
  } reg_t;

  reg_t plain[$];
  logic [31:0] value[int];
  int unit_count[16];
  longint err_count;
  longint fatal_count;
  bit log_valid;
  bit log_fatal;
  bit log_overflow;
  logic [3:0] log_unit;
  logic [7:0] log_code;
  logic [47:0] log_addr;
  logic [15:0] log_synd;
  bit int_err;
  bit int_fatal;
  logic [CORES-1:0] fence_model;
  int clr_pulses;
  bit partition_model;
  longint ovf_count;
  longint ce_count;
  bit lost_pend;  // an event counted only while the log was empty
  bit del_busy_model;
  bit del_done_model;
  bit rsv_busy_model;

  function automatic void fail(string text);
    errors++;
    $error("tb_ras: cycle %0d: %s", cycle, text);
  endfunction

  function automatic void add_plain(logic [11:0] offset, logic [31:0] writable, logic [31:0] reset,
                                    bit locked);
    reg_t r;
    r.offset = offset;
    r.writable = writable;
    r.reset = reset;
    r.locked = locked;
    plain.push_back(r);
  endfunction

  function automatic void build_model();
    plain.delete();
    add_plain(BL2_REG_CTRL, 32'h1, 32'h0, 0);
    add_plain(BL2_REG_HOME, 32'h0000FF3F, 32'd30, 1);
    add_plain(BL2_REG_ADDR_LO_L, 32'hFFFFFFFF, 32'h0, 1);
    add_plain(BL2_REG_ADDR_LO_H, 32'h000003FF, 32'h0, 1);
    add_plain(BL2_REG_ADDR_HI_L, 32'hFFFFFFFF, 32'h0, 1);
    add_plain(BL2_REG_ADDR_HI_H, 32'h000007FF, 32'h400, 1);
    add_plain(BL2_REG_RSV_BASE_L, 32'hFFFFFFFF, 32'h0, 1);
    add_plain(BL2_REG_RSV_BASE_H, 32'h000003FF, 32'h0, 1);
    add_plain(BL2_REG_RSV_SIZE_L, 32'hFFFFFFFF, 32'h0, 1);
    add_plain(BL2_REG_RSV_SIZE_H, 32'h000007FF, 32'h0, 1);
    add_plain(BL2_REG_RSV_WAYS, 32'h0000FFFF, 32'h0, 0);
    add_plain(BL2_REG_TO_XI, 32'h0000FFFF, 32'd512, 0);
    add_plain(BL2_REG_TO_MEM, 32'h0000FFFF, 32'd2048, 0);
    add_plain(BL2_REG_TO_PRESP, 32'h0000FFFF, 32'd512, 0);
    add_plain(BL2_REG_TO_CRESP, 32'h0000FFFF, 32'd256, 0);
    add_plain(BL2_REG_TO_FRESP, 32'h0000FFFF, 32'd4096, 0);
    add_plain(BL2_REG_TO_SNP, 32'h0000FFFF, 32'd1024, 0);
    add_plain(BL2_REG_TO_LINK, 32'hFFFFFFFF, 32'h40000100, 0);
    add_plain(BL2_REG_TO_FV, 32'h0000FFFF, 32'd4096, 0);
    add_plain(BL2_REG_LIMITS, 32'hFFFFFFFF, {8'd4, 8'd16, 8'd16, 8'd64}, 0);
    add_plain(BL2_REG_SNP_CRD, 32'h3F, 32'd24, 0);
    add_plain(BL2_REG_CORE_CAP, 32'h3F, 32'd8, 0);
    add_plain(BL2_REG_PF_THRESH, 32'h3F, 32'd8, 0);
    add_plain(BL2_REG_LINK_CTRL, ((32'h1 << LINKS) - 32'h1) | (((32'h1 << LINKS) - 32'h1) << 8),
              32'h0, 0);
    add_plain(BL2_REG_INT_ENABLE, 32'h3, 32'h0, 0);
    add_plain(BL2_REG_SCRUB, 32'h0000FFFF, 32'd4096, 0);
    add_plain(BL2_REG_DEL_CTRL, 32'h0003FFFF, 32'h0, 0);
    foreach (plain[i]) value[plain[i].offset] = plain[i].reset;
    for (int u = 0; u < 16; u++) unit_count[u] = 0;
    err_count = 0;
    fatal_count = 0;
    log_valid = 0;
    log_fatal = 0;
    log_overflow = 0;
    lost_pend = 0;
    log_unit = '0;
    log_code = '0;
    log_addr = '0;
    log_synd = '0;
    int_err = 0;
    int_fatal = 0;
    fence_model = '0;
    partition_model = 0;
    ovf_count = 0;
    ce_count = 0;
    del_busy_model = 0;
    del_done_model = 0;
    rsv_busy_model = 0;
  endfunction

  function automatic int plain_index(logic [11:0] offset);
    foreach (plain[i]) if (plain[i].offset == offset) return i;
    return -1;
  endfunction

  // APB MASTER
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = write ? strb : 4'd0;
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (!apb_pready);
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           bit expect_err = 0);
    logic [31:0] rdata;
    bit slverr;
    apb_access(1, addr, data, strb, rdata, slverr);
    if (slverr != expect_err)
      fail($sformatf("write %03h: pslverr %0d, expected %0d", addr, slverr, expect_err));
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] rdata, input bit expect_err = 0);
    bit slverr;
    apb_access(0, addr, 32'd0, 4'd0, rdata, slverr);
    if (slverr != expect_err)
      fail($sformatf("read %03h: pslverr %0d, expected %0d", addr, slverr, expect_err));
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] want, string what);
    logic [31:0] got;
    read_reg(addr, got);
    if (got !== want) fail($sformatf("%s (%03h) read %08h, expected %08h", what, addr, got, want));
  endtask

  // Writes a plain register through the model, with byte strobes.
  task automatic model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    int i = plain_index(addr);
    logic [31:0] lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    bit refused = plain[i].locked && value[BL2_REG_CTRL][0];
    bit starts_delete = (addr == BL2_REG_DEL_CTRL) && strb[3] && data[31];
    bit starts_walk = (addr == BL2_REG_RSV_WAYS) && (strb[1:0] != 2'b00);
    if (starts_delete || starts_walk) settle();
    write_reg(addr, data, strb, refused);
    if (!refused)
      value[addr] = (value[addr] & ~(lanes & plain[i].writable)) | (data & lanes & plain[i].writable);
    if (starts_delete) begin
      del_busy_model = 1;
      del_done_model = 0;
    end
    if (starts_walk) rsv_busy_model = 1;
  endtask

  // The slices answer a delete or a walk a few cycles after its start unless held.
  bit del_hold;
  bit rsv_hold;
  int del_due;
  int rsv_due;
  logic [1:0] del_slice_seen;
  int del_starts;
  int rsv_starts;

  always @(posedge clk) begin
    slc_del_done <= '0;
    slc_rsv_done <= '0;
    if (!rst_n) begin
      del_due <= -1;
      rsv_due <= -1;
    end else begin
      if (ras_del_start) begin
        del_starts <= del_starts + 1;
        del_slice_seen <= ras_del_slice;
        del_due <= int'(cycle) + 5;
      end
      if (ras_rsv_start) begin
        rsv_starts <= rsv_starts + 1;
        rsv_due <= int'(cycle) + 3;
      end
      if (del_due >= 0 && del_due <= int'(cycle) && !del_hold) begin
        slc_del_done[del_slice_seen] <= 1'b1;
        del_due <= -1;
      end
      // a held walk keeps its answers back, then gives them one slice per cycle
      if (rsv_due >= 0 && rsv_hold) rsv_due <= int'(cycle) + 1;
      for (int sl = 0; sl < SLICES; sl++)
        if (rsv_due >= 0 && rsv_due + sl == int'(cycle) && !rsv_hold) slc_rsv_done[sl] <= 1'b1;
      if (rsv_due >= 0 && rsv_due + SLICES <= int'(cycle) && !rsv_hold) rsv_due <= -1;
    end
  end

  // Waits until every started delete and walk has been answered and seen by the registers.
  task automatic settle();
    repeat (SLICES + 10) @(negedge clk);
    if (del_busy_model) begin
      del_busy_model = 0;
      del_done_model = 1;
    end
    rsv_busy_model = 0;
  endtask

  // Outputs are checked one cycle after a write, and the reserved window end, which is added
  // over two cycles, one cycle later.
  task automatic check_outputs();
    @(posedge clk);
    #1;
    begin
      automatic
      logic [42:0]
      base = {
        1'b0, value[BL2_REG_RSV_BASE_H][9:0], value[BL2_REG_RSV_BASE_L]
      };
      automatic logic [42:0] size = {value[BL2_REG_RSV_SIZE_H][10:0], value[BL2_REG_RSV_SIZE_L]};
      if (ras_enable !== value[BL2_REG_CTRL][0]) fail("ras_enable");
      if (ras_home_shift !== value[BL2_REG_HOME][5:0] || ras_home_map !== value[BL2_REG_HOME][15:8])
        fail("home outputs");
      if (ras_addr_lo !== {value[BL2_REG_ADDR_LO_H][9:0], value[BL2_REG_ADDR_LO_L]})
        fail("ras_addr_lo");
      if (ras_addr_hi !== {value[BL2_REG_ADDR_HI_H][10:0], value[BL2_REG_ADDR_HI_L]})
        fail("ras_addr_hi");
      if (ras_rsv_base !== base[41:0] || ras_rsv_size !== size) fail("reserved window outputs");
      if (ras_rsv_ways !== value[BL2_REG_RSV_WAYS][15:0]) fail("ras_rsv_ways");
      if (ras_to_xi !== value[BL2_REG_TO_XI][15:0] || ras_to_mem !== value[BL2_REG_TO_MEM][15:0] ||
        ras_to_presp !== value[BL2_REG_TO_PRESP][15:0] || ras_to_cresp !== value[BL2_REG_TO_CRESP][15:0] ||
        ras_to_fresp !== value[BL2_REG_TO_FRESP][15:0] || ras_to_snp !== value[BL2_REG_TO_SNP][15:0] ||
        ras_to_link !== value[BL2_REG_TO_LINK][15:0] || ras_link_stall !== value[BL2_REG_TO_LINK][31:16] ||
        ras_to_fv !== value[BL2_REG_TO_FV][15:0])
        fail("timeout outputs");
      if ({ras_query_limit, ras_replay_limit, ras_backoff, ras_reject_limit} !== value[BL2_REG_LIMITS])
        fail("limit outputs");
      if (ras_snp_credits !== value[BL2_REG_SNP_CRD][5:0] || ras_core_cap !== value[BL2_REG_CORE_CAP][5:0] ||
        ras_pf_thresh !== value[BL2_REG_PF_THRESH][5:0])
        fail("credit, cap or threshold outputs");
      if (ras_link_en !== value[BL2_REG_LINK_CTRL][LINKS-1:0] || ras_link_rst !== value[BL2_REG_LINK_CTRL][8+:LINKS])
        fail("link outputs");
      if (ras_partition !== partition_model)
        fail($sformatf("partition state %b, expected %b", ras_partition, partition_model));
      if (ras_scrub_gap !== value[BL2_REG_SCRUB][15:0]) fail("ras_scrub_gap");
      if (ras_core_fence !== fence_model)
        fail($sformatf("fence %b, expected %b", ras_core_fence, fence_model));
      if (irq_error !== (int_err & value[BL2_REG_INT_ENABLE][0]) || irq_fatal !== (int_fatal & value[BL2_REG_INT_ENABLE][1]))
        fail($sformatf(
             "irq %0d%0d, expected %0d%0d",
             irq_fatal,
             irq_error,
             int_fatal & value[BL2_REG_INT_ENABLE][1],
             int_err & value[BL2_REG_INT_ENABLE][0]
             ));
      @(posedge clk);
      #1;
      if (ras_rsv_end !== base + size)
        fail($sformatf("ras_rsv_end %h, expected %h", ras_rsv_end, base + size));
    end
  endtask

  task automatic check_all_registers(string when);
    logic [31:0] status;
    settle();
    foreach (plain[i]) expect_reg(plain[i].offset, value[plain[i].offset], when);
    expect_reg(BL2_REG_ID, 32'h424C3200, "ID");
    expect_reg(BL2_REG_VERSION, 32'h00010000, "VERSION");
    status = '0;
    status[0] = init_done;
    status[1] = value[BL2_REG_CTRL][0];
    status[2] = partition_model;
    status[4+:LINKS] = lnk_up;
    status[9:8] = die_id;
    status[3] = del_busy_model;
    status[10] = del_done_model;
    status[11] = rsv_busy_model;
    expect_reg(BL2_REG_STATUS, status, "STATUS");
    expect_reg(BL2_REG_FENCE, {{(32 - CORES) {1'b0}}, fence_model}, "FENCE");
    expect_reg(BL2_REG_INT_STATUS, {30'd0, int_fatal, int_err}, "INT_STATUS");
    expect_reg(BL2_REG_INT_CLEAR, 32'd0, "INT_CLEAR");
    expect_reg(BL2_REG_ERR_CNT, err_count[31:0], "ERR_CNT");
    expect_reg(BL2_REG_FATAL_CNT, fatal_count[31:0], "FATAL_CNT");
    expect_reg(BL2_REG_LOG_OVF_CNT, ovf_count[31:0], "LOG_OVF_CNT");
    expect_reg(BL2_REG_CE_CNT, ce_count[31:0], "CE_CNT");
    for (int u = 0; u < 16; u++)
      expect_reg(BL2_REG_UNIT_CNT + 4 * u, unit_count[u], $sformatf("UNIT_CNT[%0d]", u));
    expect_reg(BL2_REG_LOG_STATUS, {
               16'd0, log_code, log_unit, 1'b0, log_overflow, log_fatal, log_valid}, "LOG_STATUS");
    if (log_valid) begin
      expect_reg(BL2_REG_LOG_ADDR_L, log_addr[31:0], "LOG_ADDR_L");
      expect_reg(BL2_REG_LOG_ADDR_H, {16'd0, log_addr[47:32]}, "LOG_ADDR_H");
      expect_reg(BL2_REG_LOG_SYND, {16'd0, log_synd}, "LOG_SYND");
    end
    check_outputs();
  endtask

  function automatic longint saturate(longint count);
    return (count < 64'hFFFF_FFFF) ? count + 1 : count;
  endfunction

  // Applies the event driven on port p to the model, with counters saturating at 32 bits.
  function automatic void model_event(int p);
    if (unit_count[evt_unit[p*4+:4]] != -1) unit_count[evt_unit[p*4+:4]]++;
    if ((evt_unit[p*4+:4] == BL2_UNIT_DIR && evt_code[p*8+:8] == BL2_DIR_EVT_CE) ||
        (evt_unit[p*4+:4] == BL2_UNIT_DATA && evt_code[p*8+:8] == BL2_DATA_EVT_CE) ||
        (evt_unit[p*4+:4] == BL2_UNIT_LINK && evt_code[p*8+:8] == BL2_LINK_EVT_CORRECTED))
      ce_count = saturate(ce_count);
    err_count = saturate(err_count);
    if (evt_fatal[p]) begin
      fatal_count = saturate(fatal_count);
      int_fatal = 1;
    end else begin
      int_err = 1;
    end
    if (!log_valid) begin
      log_valid = 1;
      log_fatal = evt_fatal[p];
      log_overflow = lost_pend;
      lost_pend = 0;
      log_unit = evt_unit[p*4+:4];
      log_code = evt_code[p*8+:8];
      log_addr = evt_addr[p*48+:48];
      log_synd = evt_syndrome[p*16+:16];
    end else begin
      log_overflow = 1;
      ovf_count = saturate(ovf_count);
    end
  endfunction

  // EVENT SOURCES
  // One burst of random events, driven for one cycle each, applied to the model as it goes.
  task automatic event_burst(int cycles, int density);
    repeat (cycles) begin
      @(negedge clk);
      for (int p = 0; p < EVT_PORTS; p++) begin
        evt_valid[p] = ($urandom_range(99) < density);
        evt_unit[p*4+:4] = $urandom_range(15);
        evt_code[p*8+:8] = $urandom;
        evt_addr[p*48+:48] = {$urandom, $urandom};
        evt_syndrome[p*16+:16] = $urandom;
        evt_fatal[p] = ($urandom_range(9) == 0);
        // a quarter of the events are the corrected kinds
        case ($urandom_range(11))
          0: {evt_unit[p*4+:4], evt_code[p*8+:8]} = {BL2_UNIT_DIR, BL2_DIR_EVT_CE};
          1: {evt_unit[p*4+:4], evt_code[p*8+:8]} = {BL2_UNIT_DATA, BL2_DATA_EVT_CE};
          2: {evt_unit[p*4+:4], evt_code[p*8+:8]} = {BL2_UNIT_LINK, BL2_LINK_EVT_CORRECTED};
          default: ;
        endcase
      end
      for (int p = 0; p < EVT_PORTS; p++) if (evt_valid[p]) model_event(p);
    end
    @(negedge clk);
    evt_valid = '0;
    evt_fatal = '0;
    repeat (4) @(negedge clk);  // counting finishes three cycles after the last event
  endtask

  // EVENTS COUNTED ONLY
  // A unit reports n events that it could not offer to the log. They count as events the log
  // did not keep, and set the overflow flag now or with the next event the log keeps.
  task automatic lost_pulse(int n, logic [3:0] unit);
    @(negedge clk);
    evt_lost_n = 4'(n);
    evt_lost_unit = unit;
    @(negedge clk);
    evt_lost_n = '0;
    unit_count[unit] += n;
    err_count += n;
    ovf_count += n;
    int_err = 1;
    if (log_valid) log_overflow = 1;
    else lost_pend = 1;
    repeat (4) @(negedge clk);
  endtask

  // LINK STATES
  // A link that falls while its enable bit is set puts the model in the partition state, unless
  // it went down for a re-init after lost credits.
  task automatic set_links(logic [LINKS-1:0] up);
    @(negedge clk);
    for (int l = 0; l < LINKS; l++) begin
      if (lnk_up[l] && !up[l] && value[BL2_REG_LINK_CTRL][l] && !lnk_reinit[l]) partition_model = 1;
    end
    lnk_up = up;
    @(negedge clk);
  endtask

  // PARTITION CLEAR PULSES
  always @(posedge clk) if (ras_partition_clr) clr_pulses++;

  // MAIN SEQUENCE
  // INTERRUPT OUTPUT TIMING
  // Each output must take, at every rising edge, the AND of its INT_STATUS and INT_ENABLE bits as
  // they stood before that edge, and change at no other time. The two bits are read from the
  // unit's own flops, which the register reads check against the model.
  wire [1:0] int_status_bits = u_dut.int_status;
  wire [1:0] int_enable_bits = u_dut.r_int_enable[1:0];
  logic [1:0] irq_due;
  bit irq_armed;
  realtime last_edge;

  always @(posedge clk) begin
    last_edge = $realtime;
    if (rst_n && irq_armed && {irq_fatal, irq_error} !== irq_due) begin
      fail($sformatf("irq fatal %b error %b, expected %b %b one cycle after status and enable",
                     irq_fatal, irq_error, irq_due[1], irq_due[0]));
    end
    irq_due <= int_status_bits & int_enable_bits;
    irq_armed <= rst_n;
  end

  always @(irq_error or irq_fatal) begin
    if (rst_n && $realtime != last_edge) begin
      fail("interrupt output changed between clock edges");
    end
  end

  // Records whether the error enable fell at the edge at which the error status rose, and any
  // rise of irq_error, for the same-edge case below.
  bit same_edge_seen;
  int same_edge_count;
  int irq_error_rises;
  always @(posedge clk) begin
    if (rst_n && int_enable_bits[0] && !int_status_bits[0]) begin
      #1;
      if (!int_enable_bits[0] && int_status_bits[0]) same_edge_seen = 1;
    end
  end
  int irq_fatal_rises;
  always @(posedge irq_error) if (rst_n) irq_error_rises++;
  always @(posedge irq_fatal) if (rst_n) irq_fatal_rises++;

  initial begin
    int seed;
    int del_before;
    int rsv_before;
    logic [31:0] got;
    // +seed=N overrides; otherwise the seed follows the simulator seed
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    void'($urandom(seed));
    build_model();
    #1 rst_n = 1'b0;

    // the port is not ready while in reset
    repeat (3) @(posedge clk);
    if (apb_pready !== 1'b0) fail("pready high during reset");

    // an access whose setup phase is the first cycle after reset ends
    @(negedge clk);
    rst_n = 1'b1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = BL2_REG_ID;
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (!apb_pready);
    if (apb_prdata !== 32'h424C3200 || apb_pslverr)
      fail($sformatf("first read after reset returned %08h", apb_prdata));
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;

    // an access whose setup phase falls inside the reset, as behind the reset synchronizer
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = BL2_REG_ID;
    @(negedge clk);
    apb_penable = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    do @(posedge clk); while (!apb_pready);
    if (apb_prdata !== 32'h424C3200 || apb_pslverr)
      fail($sformatf("read set up during reset returned %08h", apb_prdata));
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;

    // STATUS.INIT_DONE rises in the cycle after init_done, with the port readies
    @(negedge clk);
    init_done = 1'b1;
    apb_psel = 1'b1;
    apb_paddr = BL2_REG_STATUS;
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (!apb_pready);
    if (apb_prdata[0] !== 1'b0) fail("STATUS.INIT_DONE set in the cycle the sweep reported its end");
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;

    // reset values
    lnk_up = 3'b101;
    check_all_registers("reset value");

    // writes with random data and byte strobes
    repeat (300) begin
      automatic int i = $urandom_range(plain.size() - 1);
      automatic logic [3:0] strb = $urandom_range(15);
      if (strb == 0) strb = 4'hF;
      model_write(plain[i].offset, $urandom, strb);
      check_outputs();
    end
    check_all_registers("after random writes");

    // reserved window end with a carry through every bit
    model_write(BL2_REG_CTRL, 32'h0, 4'hF);
    model_write(BL2_REG_RSV_BASE_L, 32'hFFFF_FFFF, 4'hF);
    model_write(BL2_REG_RSV_BASE_H, 32'h0000_03FF, 4'hF);
    model_write(BL2_REG_RSV_SIZE_L, 32'h0000_0001, 4'hF);
    model_write(BL2_REG_RSV_SIZE_H, 32'h0000_0000, 4'hF);
    check_outputs();

    // locked registers while enabled
    model_write(BL2_REG_CTRL, 32'h1, 4'hF);
    model_write(BL2_REG_HOME, 32'h0000_1234, 4'hF);
    model_write(BL2_REG_RSV_SIZE_L, 32'hFFFF_0000, 4'hF);
    model_write(BL2_REG_TO_XI, 32'h0000_0777, 4'hF);
    check_all_registers("while enabled");
    model_write(BL2_REG_CTRL, 32'h0, 4'hF);
    model_write(BL2_REG_HOME, 32'h0000_1234, 4'hF);
    check_all_registers("after disable");

    // unmapped offsets answer with an error and change nothing
    read_reg(12'h03C, got, 1);
    read_reg(12'h140, got, 1);
    read_reg(12'hFFC, got, 1);
    write_reg(12'h0B0, 32'hFFFF_FFFF, 4'hF, 1);
    write_reg(BL2_REG_ID, 32'h0, 4'hF, 0);
    check_all_registers("after unmapped accesses");

    // byte offsets inside a register word are undefined addresses
    for (int b = 1; b < 4; b++) begin
      read_reg(BL2_REG_ID + b, got, 1);
      if (got !== 32'd0) fail($sformatf("read %03h returned %08h, expected 0", BL2_REG_ID + b, got));
      read_reg(BL2_REG_UNIT_CNT + 4 * 3 + b, got, 1);
      if (got !== 32'd0) fail($sformatf("read %03h returned %08h, expected 0", BL2_REG_UNIT_CNT + 12 + b, got));
      write_reg(BL2_REG_CTRL + b, 32'hFFFF_FFFF, 4'hF, 1);
      write_reg(BL2_REG_TO_XI + b, 32'h0000_0123, 4'hF, 1);
      write_reg(BL2_REG_FENCE + b, 32'hFFFF_FFFF, 4'hF, 1);
      write_reg(BL2_REG_UNIT_CNT + 4 * 3 + b, 32'h0000_0077, 4'hF, 1);
    end
    check_all_registers("after accesses inside register words");

    // partition clear is a pulse and reads back as zero
    clr_pulses = 0;
    write_reg(BL2_REG_CTRL, 32'h2);
    repeat (2) @(posedge clk);
    if (clr_pulses != 1) fail($sformatf("partition clear gave %0d pulses", clr_pulses));
    check_all_registers("after partition clear");

    // fabric partition state
    model_write(BL2_REG_LINK_CTRL, 32'h7, 4'hF);
    set_links(3'b111);
    check_all_registers("with every link up");
    set_links(3'b101);
    if (!partition_model) fail("bench: the unplanned loss did not reach the model");
    check_all_registers("after an unplanned link loss");
    set_links(3'b111);
    check_all_registers("after the lost link came back");
    model_write(BL2_REG_CTRL, value[BL2_REG_CTRL] | 32'h2, 4'hF);
    partition_model = 0;
    check_all_registers("after the partition clear");
    lnk_reinit = 3'b010;
    set_links(3'b101);
    check_all_registers("after a link went down for a credit re-init");
    set_links(3'b111);
    lnk_reinit = 3'b000;
    check_all_registers("after the credit re-init");
    model_write(BL2_REG_CTRL, value[BL2_REG_CTRL] | 32'h2, 4'hF);
    partition_model = 0;
    check_all_registers("after leaving the partition state");

    // a planned removal clears the enable first, so the loss that follows is not a partition
    model_write(BL2_REG_LINK_CTRL, 32'h6, 4'hF);
    set_links(3'b110);
    if (partition_model) fail("bench: the planned removal reached the model as a partition");
    check_all_registers("after a planned removal");

    // a loss in the cycle of the clear keeps the state
    fork
      model_write(BL2_REG_CTRL, value[BL2_REG_CTRL] | 32'h2, 4'hF);
      begin
        @(posedge ras_partition_clr);
        #1;
        lnk_up[1] = 1'b0;
      end
    join
    partition_model = 1;
    check_all_registers("after a loss racing the clear");
    set_links(3'b111);
    model_write(BL2_REG_CTRL, value[BL2_REG_CTRL] | 32'h2, 4'hF);
    partition_model = 0;
    check_all_registers("after the second clear");

    // a report from the fabric units also enters the state
    @(negedge clk);
    fab_partition = 1'b1;
    @(negedge clk);
    fab_partition = 1'b0;
    partition_model = 1;
    check_all_registers("after a fabric report");
    model_write(BL2_REG_LINK_CTRL, 32'h0, 4'hF);
    set_links(3'b101);
    check_all_registers("after the links were disabled");

    // events, log, counters and interrupts
    model_write(BL2_REG_INT_ENABLE, 32'h3, 4'hF);
    event_burst(1, 100);
    check_all_registers("after a full burst");
    repeat (20) begin
      event_burst($urandom_range(1, 30), $urandom_range(5, 60));
      check_all_registers("after events");
      if ($urandom_range(1)) begin
        write_reg(BL2_REG_LOG_STATUS, 32'h1);
        log_valid = 0;
        log_overflow = 0;
      end
      if ($urandom_range(1)) begin
        automatic logic [1:0] which = $urandom_range(3);
        write_reg(BL2_REG_INT_CLEAR, {30'd0, which});
        if (which[0]) int_err = 0;
        if (which[1]) int_fatal = 0;
      end
      check_all_registers("after clears");
    end

    // status stays pending while the interrupt outputs are disabled
    model_write(BL2_REG_INT_ENABLE, 32'h0, 4'hF);
    event_burst(2, 100);
    check_all_registers("with interrupts disabled");
    model_write(BL2_REG_INT_ENABLE, 32'h2, 4'hF);
    check_all_registers("with the fatal interrupt enabled");
    model_write(BL2_REG_INT_ENABLE, 32'h1, 4'hF);
    check_all_registers("with the error interrupt enabled");
    model_write(BL2_REG_INT_ENABLE, 32'h3, 4'hF);

    // a log clear in the same cycle as a new event keeps the new event
    write_reg(BL2_REG_LOG_STATUS, 32'h1);
    log_valid = 0;
    event_burst(1, 100);
    check_all_registers("after a log clear with a new event");

    // events counted only, with the log full and with it empty
    lost_pulse(2, BL2_UNIT_FREQ);
    check_all_registers("after two events counted only with the log full");
    write_reg(BL2_REG_LOG_STATUS, 32'h1);
    log_valid = 0;
    log_overflow = 0;
    lost_pulse(3, BL2_UNIT_FSNP);
    check_all_registers("after three events counted only with the log empty");
    event_burst(1, 100);
    check_all_registers("after the event that follows them");
    fork
      write_reg(BL2_REG_LOG_STATUS, 32'h1);
      begin
        // the event is sampled at the same edge as the access phase of the clear
        @(negedge clk);
        @(negedge clk);
        evt_valid = 1;
        evt_unit[3:0] = 4'd5;
        evt_code[7:0] = 8'h77;
        evt_addr[47:0] = 48'h1234_5678_9ABC;
        evt_syndrome[15:0] = 16'hBEEF;
        evt_fatal[0] = 1'b0;
        @(negedge clk);
        evt_valid = '0;
      end
    join
    unit_count[5]++;
    err_count++;
    int_err = 1;
    log_valid = 1;
    log_fatal = 0;
    log_overflow = 0;
    log_unit = 4'd5;
    log_code = 8'h77;
    log_addr = 48'h1234_5678_9ABC;
    log_synd = 16'hBEEF;
    repeat (4) @(negedge clk);
    check_all_registers("after clear racing an event");

    // counters are writable and saturate
    write_reg(BL2_REG_ERR_CNT, 32'hFFFF_FFFE);
    write_reg(BL2_REG_UNIT_CNT + 4 * 3, 32'h10);
    err_count = 32'hFFFF_FFFE;
    unit_count[3] = 32'h10;
    @(negedge clk);
    for (int p = 0; p < EVT_PORTS; p++) begin
      evt_valid[p] = (p < 3);
      evt_unit[p*4+:4] = 4'd3;
      evt_code[p*8+:8] = 8'h21;
      evt_fatal[p] = 1'b0;
    end
    @(negedge clk);
    evt_valid = '0;
    repeat (4) @(negedge clk);
    err_count = 32'hFFFF_FFFF;
    unit_count[3] += 3;
    log_overflow = 1;
    ovf_count += 3;
    check_all_registers("after saturation");

    // the overflow and corrected-event counters are writable and saturate as well
    write_reg(BL2_REG_LOG_OVF_CNT, 32'hFFFF_FFFE);
    write_reg(BL2_REG_CE_CNT, 32'hFFFF_FFFD);
    @(negedge clk);
    for (int p = 0; p < EVT_PORTS; p++) begin
      evt_valid[p] = (p < 4);
      evt_unit[p*4+:4] = BL2_UNIT_DATA;
      evt_code[p*8+:8] = BL2_DATA_EVT_CE;
      evt_fatal[p] = 1'b0;
    end
    @(negedge clk);
    evt_valid = '0;
    repeat (4) @(negedge clk);
    unit_count[BL2_UNIT_DATA] += 4;
    ovf_count = 32'hFFFF_FFFF;
    ce_count = 32'hFFFF_FFFF;
    check_all_registers("after overflow and corrected-count saturation");

    // a line delete runs until its own slice answers, and a second START meanwhile is refused
    settle();
    del_before = del_starts;
    del_hold = 1;
    model_write(BL2_REG_DEL_CTRL, 32'h8001_5559, 4'hF);
    repeat (2) @(negedge clk);
    if (ras_del_slice !== 2'd1 || ras_del_set !== 12'h555 || ras_del_way !== 4'd9)
      fail($sformatf("delete names slice %0d set %h way %0d", ras_del_slice, ras_del_set, ras_del_way));
    if (del_starts != del_before + 1) fail($sformatf("%0d delete start pulses", del_starts - del_before));
    expect_reg(BL2_REG_STATUS, {20'd0, 1'b0, 1'b0, die_id, 1'b0, lnk_up, 1'b1, partition_model,
                                value[BL2_REG_CTRL][0], init_done}, "STATUS while deleting");
    write_reg(BL2_REG_DEL_CTRL, 32'h8000_0001, 4'hF, 1);
    @(negedge clk);
    slc_del_done[0] = 1'b1;  // another slice's answer does not end it
    @(negedge clk);
    slc_del_done[0] = 1'b0;
    expect_reg(BL2_REG_STATUS, {20'd0, 1'b0, 1'b0, die_id, 1'b0, lnk_up, 1'b1, partition_model,
                                value[BL2_REG_CTRL][0], init_done}, "STATUS after another slice");
    del_hold = 0;
    check_all_registers("after the delete");
    if (del_starts != del_before + 1) fail("a refused START started a delete");

    // a delete named for a slice the build lacks ends at once, with no slice answering
    del_hold = 1;
    model_write(BL2_REG_DEL_CTRL, 32'h8003_0012, 4'hF);
    repeat (3) @(negedge clk);
    expect_reg(BL2_REG_STATUS, {20'd0, 1'b0, 1'b1, die_id, 1'b0, lnk_up, 1'b0, partition_model,
                                value[BL2_REG_CTRL][0], init_done}, "STATUS after a delete in no slice");
    del_hold = 0;
    check_all_registers("after a delete in no slice");

    // a mask write walks every slice, with the mask it replaced, until the last one answers
    rsv_before = rsv_starts;
    model_write(BL2_REG_RSV_WAYS, 32'h0000_00F0, 4'hF);
    settle();
    rsv_hold = 1;
    model_write(BL2_REG_RSV_WAYS, 32'h0000_0F00, 4'hF);
    repeat (2) @(negedge clk);
    if (ras_rsv_old !== 16'h00F0) fail($sformatf("walk old mask %h", ras_rsv_old));
    if (ras_rsv_ways !== 16'h0F00) fail($sformatf("walk new mask %h", ras_rsv_ways));
    write_reg(BL2_REG_RSV_WAYS, 32'h0000_0001, 4'hF, 1);
    if (ras_rsv_ways !== 16'h0F00) fail("a refused mask write changed the mask");
    expect_reg(BL2_REG_STATUS, {20'd0, 1'b1, del_done_model, die_id, 1'b0, lnk_up, 1'b0, partition_model,
                                value[BL2_REG_CTRL][0], init_done}, "STATUS while walking");
    rsv_hold = 0;
    check_all_registers("after the walks");
    if (rsv_starts != rsv_before + 2) fail($sformatf("%0d walk start pulses", rsv_starts - rsv_before));

    // XI ack timeouts fence cores, software may also fence and unfence
    @(negedge clk);
    xi_timeout_valid = '1;
    xi_timeout_core  = {4'd1, 4'd2} & {(SLICES * 4) {1'b1}};
    @(negedge clk);
    xi_timeout_valid = '0;
    fence_model[1]   = 1;
    fence_model[2]   = 1;
    @(negedge clk);
    check_all_registers("after XI timeouts");
    write_reg(BL2_REG_FENCE, 32'h1);
    fence_model = 1;
    check_all_registers("after fence write");

    // INT_ENABLE.ERROR cleared at the edge at which an event sets INT_STATUS.ERROR
    // The write and the event are started at a range of offsets, so that at least one pair meets
    // at one edge whatever the two paths take.
    same_edge_count = 0;
    for (int offset = 0; offset < 8; offset++) begin
      int rises_before;
      same_edge_seen = 0;
      write_reg(BL2_REG_INT_CLEAR, 32'h3);
      int_err = 0;
      int_fatal = 0;
      model_write(BL2_REG_INT_ENABLE, 32'h1, 4'hF);
      repeat (3) @(negedge clk);
      if (irq_error !== 1'b0) fail("irq_error high with INT_STATUS.ERROR clear");
      rises_before = irq_error_rises;
      fork
        model_write(BL2_REG_INT_ENABLE, 32'h0, 4'hF);
        begin
          repeat (offset) @(negedge clk);
          evt_valid[0] = 1'b1;
          evt_fatal[0] = 1'b0;
          evt_unit[3:0] = BL2_UNIT_HOME;
          evt_code[7:0] = 8'h02;
          evt_addr[47:0] = 48'h0000_1234_5680;
          evt_syndrome[15:0] = 16'h00A5;
          model_event(0);
          @(negedge clk);
          evt_valid = '0;
        end
      join
      repeat (6) @(negedge clk);
      if (same_edge_seen) begin
        same_edge_count++;
        if (irq_error_rises != rises_before)
          fail($sformatf("irq_error pulsed with the enable cleared, event offset %0d", offset));
      end
    end
    if (same_edge_count == 0)
      fail("no event set INT_STATUS.ERROR at the edge that cleared INT_ENABLE.ERROR");
    check_all_registers("after enable clears beside events");
    if (irq_error_rises == 0 || irq_fatal_rises == 0) fail("an interrupt output never rose in the run");

    // reset in the middle of a register write
    // The held transfer completes once the reset ends, so its value is the only one changed.
    fork
      write_reg(BL2_REG_TO_MEM, 32'h1111);
      begin
        @(negedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        build_model();
        init_done = 1'b0;
        repeat (2) @(negedge clk);
        if (apb_pready !== 1'b0) fail("pready high during the second reset");
        rst_n = 1'b1;
      end
    join
    value[BL2_REG_TO_MEM] = 32'h1111;
    check_all_registers("after second reset, which also left the partition state");

    if (errors != 0) $fatal(1, "tb_ras: FAIL with %0d errors", errors);
    $display("tb_ras: PASS after %0d cycles", cycle);
    $finish;
  end

endmodule
