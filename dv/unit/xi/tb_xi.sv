// Unit test of the cross-interrogate engine against a job model, core port models and fencing

module tb_xi;

  parameter int CORES = 4;
  parameter int NJOBS = 3000;
  parameter int WATCHDOG = 300000;

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"

  localparam int SLOTS = BL2_XI_SLOTS;
  localparam int TIMEOUT = 300;
  localparam int DEAD_AT = NJOBS / 2;  // first window of silent cores, by jobs created
  localparam int DEAD_AGAIN = 3 * NJOBS / 4;  // second window
  localparam int DEAD_JOBS = 150;  // length of each window
  localparam int UNFENCE_AFTER = 40;  // cycles a fence is held before software clears it
  localparam int SLOW_CORE = 1;  // sometimes acks late, within the time-out
  localparam int FENCE_SLACK = CORES + 8;  // expiry to fence, one report per core
  localparam int RESET_AT = NJOBS / 4;
  localparam int STRAY_CORE = CORES - 1;  // acks a slot it does not hold, once quiet
  localparam int STRAY_SLOT = 5;
  localparam int MAXJOB = NJOBS + 64;
  localparam int LINE_BASE = 32'h1234_0000;

  // DUT PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CORES-1:0] ras_core_fence = '0;
  logic lfc_xi_valid = 1'b0;
  logic [5:0] lfc_xi_trk = '0;
  logic [CORES-1:0] lfc_xi_vec = '0;
  logic lfc_xi_kind = 1'b0;
  logic lfc_xi_ro = 1'b0;
  logic [BL2_LINE_W-1:0] lfc_xi_line = '0;
  wire xi_job_ready_lfc;
  logic io_xi_valid = 1'b0;
  logic [5:0] io_xi_trk = '0;
  logic [CORES-1:0] io_xi_vec = '0;
  logic io_xi_kind = 1'b0;
  logic [BL2_LINE_W-1:0] io_xi_line = '0;
  wire xi_job_ready_io;
  wire [CORES-1:0] xi_out_valid;
  wire [3:0] xi_out_slot;
  wire xi_out_kind;
  wire [BL2_LINE_W-1:0] xi_out_line;
  wire [CORES-1:0] cif_xi_take;
  logic [CORES-1:0] cif_xi_dlv = '0;
  logic [CORES-1:0] cif_xia_valid = '0;
  logic [CORES*4-1:0] cif_xia_slot = '0;
  wire xi_done_valid;
  wire [2:0] xi_done_class;
  wire [5:0] xi_done_trk;
  wire xi_early_valid;
  wire [2:0] xi_early_class;
  wire [5:0] xi_early_trk;
  wire xi_timeout_valid;
  wire [3:0] xi_timeout_core;
  wire xi_evt_valid;
  wire [7:0] xi_evt_code;
  wire [BL2_PA_W-1:0] xi_evt_addr;
  wire [15:0] xi_evt_syndrome;

  // The core interface takes an offered XI in the same cycle when the core's
  // output register is empty or delivering, unless its egress holds the line.
  logic [CORES-1:0] take_gate = '0;
  assign cif_xi_take = xi_out_valid & take_gate;

  bl2_xi #(
      .CORES(CORES),
      .TRK_W(6),
      .TO_W (16)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ras_core_fence(ras_core_fence),
      .ras_to_xi(16'(TIMEOUT)),
      .lfc_xi_valid(lfc_xi_valid),
      .lfc_xi_trk(lfc_xi_trk),
      .lfc_xi_vec(lfc_xi_vec),
      .lfc_xi_kind(lfc_xi_kind),
      .lfc_xi_ro(lfc_xi_ro),
      .lfc_xi_line(lfc_xi_line),
      .xi_job_ready_lfc(xi_job_ready_lfc),
      .io_xi_valid(io_xi_valid),
      .io_xi_trk(io_xi_trk),
      .io_xi_vec(io_xi_vec),
      .io_xi_kind(io_xi_kind),
      .io_xi_line(io_xi_line),
      .xi_job_ready_io(xi_job_ready_io),
      .xi_out_valid(xi_out_valid),
      .xi_out_slot(xi_out_slot),
      .xi_out_kind(xi_out_kind),
      .xi_out_line(xi_out_line),
      .cif_xi_take(cif_xi_take),
      .cif_xi_dlv(cif_xi_dlv),
      .cif_xia_valid(cif_xia_valid),
      .cif_xia_slot(cif_xia_slot),
      .xi_done_valid(xi_done_valid),
      .xi_done_class(xi_done_class),
      .xi_done_trk(xi_done_trk),
      .xi_early_valid(xi_early_valid),
      .xi_early_class(xi_early_class),
      .xi_early_trk(xi_early_trk),
      .xi_timeout_valid(xi_timeout_valid),
      .xi_timeout_core(xi_timeout_core),
      .xi_evt_valid(xi_evt_valid),
      .xi_evt_code(xi_evt_code),
      .xi_evt_addr(xi_evt_addr),
      .xi_evt_syndrome(xi_evt_syndrome)
  );

  always #5 clk = ~clk;

  // JOB MODEL
  // Per job and core: 0 not targeted, 1 to offer, 2 taken, 3 delivered, 4 acked or fenced.
  localparam int C_NONE = 0;
  localparam int C_PEND = 1;
  localparam int C_TAKEN = 2;
  localparam int C_DLV = 3;
  localparam int C_DONE = 4;

  int errors = 0;
  int cycle = 0;
  int created = 0;
  int finished = 0;
  int resets = 0;
  int stat_early = 0;
  int stat_done = 0;
  int stat_timeout = 0;
  int stat_fenced_jobs = 0;
  int stat_multi = 0;
  int stat_multi_timeout = 0;  // jobs that timed out on two cores or more

  bit j_live[MAXJOB];
  bit j_io[MAXJOB];
  int j_trk[MAXJOB];
  int j_kind[MAXJOB];
  bit j_ro[MAXJOB];
  int j_slot[MAXJOB];
  int j_born[MAXJOB];
  int j_load[MAXJOB];  // cycle the engine took the job, -1 before
  int j_fenced[MAXJOB];  // cores of the job fenced by a timeout
  bit j_late[MAXJOB];  // already failed for a core left unfenced
  int j_core[MAXJOB][CORES];

  bit trk_busy[2][64];
  int trk_job[2][64];
  int act_ids[$];  // jobs that are live or still hold cores

  // core output registers and acks
  bit creg_valid[CORES];
  int creg_job[CORES];
  int creg_wait[CORES];
  int ack_q[CORES][$];
  int ack_wait[CORES];
  int dlv_pend[CORES];  // job whose delivery notice goes out next cycle
  int ack_job[CORES];  // job whose ack goes out next cycle
  bit fenced[CORES];
  bit stray_armed = 0;
  int stray_events = 0;
  int lfc_drv_id = -1;  // job on each intake port
  int io_drv_id = -1;

  int fenced_at[CORES];

  // directed end case: one job to every core, two of them silent
  bit directed = 0;
  int directed_jobs = 0;
  logic [CORES-1:0] directed_silent = '0;

  // Cores that take XIs and never answer: the lowest and the highest in the first window,
  // all but the highest in the second.
  function automatic bit silent(input int c);
    if (directed) return directed_silent[c];
    if (created >= DEAD_AT && created < DEAD_AT + DEAD_JOBS) return c == 0 || c == CORES - 1;
    if (created >= DEAD_AGAIN && created < DEAD_AGAIN + DEAD_JOBS) return c != CORES - 1;
    return 0;
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("tb_xi cycle %0d: %s", cycle, what);
  endtask

  function automatic int job_of_line(input logic [BL2_LINE_W-1:0] line);
    int id = int'(line) - LINE_BASE;
    if (id < 0 || id >= created || !j_live[id]) return -1;
    return id;
  endfunction

  function automatic int job_of_slot(input int slot);
    foreach (act_ids[k]) begin
      if (j_live[act_ids[k]] && j_slot[act_ids[k]] == slot) return act_ids[k];
    end
    return -1;
  endfunction

  function automatic int job_of_trk(input bit io, input int trk);
    if (trk < 0 || trk > 63 || !trk_busy[io][trk]) return -1;
    return trk_job[io][trk];
  endfunction

  function automatic bit has_free_trk(input bit io);
    for (int t = 0; t < (io ? 8 : 48); t++) if (!trk_busy[io][t]) return 1;
    return 0;
  endfunction

  task automatic prune();
    for (int k = act_ids.size() - 1; k >= 0; k--) begin
      if (!j_live[act_ids[k]] && all_at_least(act_ids[k], C_DONE)) act_ids.delete(k);
    end
  endtask

  function automatic bit all_at_least(input int id, input int level);
    for (int c = 0; c < CORES; c++) begin
      if (j_core[id][c] != C_NONE && j_core[id][c] < level) return 0;
    end
    return 1;
  endfunction

  task automatic retire(input int id);
    j_live[id] = 0;
    trk_busy[j_io[id]][j_trk[id]] = 0;
    finished++;
  endtask

  task automatic fence_core(input int c);
    fenced[c] = 1;
    foreach (act_ids[k]) begin
      if (j_core[act_ids[k]][c] != C_NONE) j_core[act_ids[k]][c] = C_DONE;
    end
    creg_valid[c] = 0;
    ack_q[c].delete();
    dlv_pend[c] = -1;
  endtask

  task automatic flush_model();
    foreach (act_ids[k]) begin
      if (j_live[act_ids[k]]) begin
        j_live[act_ids[k]] = 0;
        finished++;
      end
      for (int c = 0; c < CORES; c++) j_core[act_ids[k]][c] = C_NONE;
    end
    act_ids.delete();
    for (int k = 0; k < 2; k++) for (int t = 0; t < 64; t++) trk_busy[k][t] = 0;
    for (int c = 0; c < CORES; c++) begin
      creg_valid[c] = 0;
      ack_q[c].delete();
      ack_wait[c] = 0;
      dlv_pend[c] = -1;
    end
  endtask

  task automatic new_job(input bit io, output int id);
    int trk;
    id = created;
    created++;
    do trk = $urandom_range(0, io ? 7 : 47); while (trk_busy[io][trk]);
    trk_busy[io][trk] = 1;
    trk_job[io][trk] = id;
    act_ids.push_back(id);
    j_live[id] = 1;
    j_io[id] = io;
    j_trk[id] = trk;
    j_kind[id] = ($urandom_range(0, 2) == 0 && !directed) ? XI_DEMOTE : XI_INV;
    j_ro[id] = !io && !directed && ($urandom_range(0, 1) == 0);
    j_slot[id] = -1;
    j_born[id] = cycle;
    j_load[id] = -1;
    j_fenced[id] = 0;
    j_late[id] = 0;
    for (int c = 0; c < CORES; c++) begin
      bit hit = directed || ($urandom_range(0, 1) == 0);
      j_core[id][c] = (hit && !fenced[c]) ? C_PEND : C_NONE;
    end
  endtask

  // MAIN LOOP
  initial begin
    for (int c = 0; c < CORES; c++) fenced[c] = 0;
    flush_model();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      fail($sformatf("watchdog: %0d of %0d jobs finished", finished, created));
      $fatal(1, "tb_xi: watchdog expired");
    end
    if (rst_n) step();
  end

  task automatic step();
    int id;
    int vec;

    // offer
    if (xi_out_valid != '0) begin
      id = job_of_line(xi_out_line);
      if (id < 0) begin
        fail("offer for no live job");
      end else begin
        if (j_slot[id] < 0) begin
          if (job_of_slot(xi_out_slot) >= 0) fail("two live jobs in one slot");
          j_slot[id] = xi_out_slot;
        end else if (j_slot[id] != xi_out_slot) begin
          fail($sformatf(
               "job %0d offered with slot %0d, first seen %0d", id, xi_out_slot, j_slot[id]));
        end
        if (xi_out_kind != j_kind[id][0])
          fail($sformatf("job %0d offered with the wrong kind", id));
        // The engine registers the fence, so a core may still be offered in the
        // cycle after the model fenced it. The core interface never takes it then.
        for (int c = 0; c < CORES; c++) begin
          if (xi_out_valid[c] && !fenced[c] && j_core[id][c] != C_PEND)
            fail($sformatf("job %0d offered to core %0d in state %0d", id, c, j_core[id][c]));
        end
        if ($countones(xi_out_valid) > 1) stat_multi++;
        for (int c = 0; c < CORES; c++) begin
          if (cif_xi_take[c] && !fenced[c]) begin
            j_core[id][c] = C_TAKEN;
            creg_valid[c] = 1;
            creg_job[c] = id;
            creg_wait[c] = silent(c) ? 1000000 :
                (c == SLOW_CORE && $urandom_range(0, 49) == 0) ? TIMEOUT / 2 : $urandom_range(0, 4);
          end
        end
      end
    end

    // delivery notices and acks seen this edge
    for (int c = 0; c < CORES; c++) begin
      if (cif_xi_dlv[c] && dlv_pend[c] >= 0) begin
        if (j_core[dlv_pend[c]][c] == C_TAKEN) j_core[dlv_pend[c]][c] = C_DLV;
        dlv_pend[c] = -1;
      end
      if (cif_xia_valid[c] && j_core[ack_job[c]][c] != C_NONE) j_core[ack_job[c]][c] = C_DONE;
    end

    // reports
    if (xi_early_valid) begin
      id = job_of_trk(xi_early_class == PC_IO, xi_early_trk);
      stat_early++;
      if (xi_early_class != PC_REPASS) fail("early report for an I/O job");
      if (id < 0) begin
        fail("early report for no live job");
      end else begin
        if (j_kind[id] != XI_INV || !j_ro[id])
          fail($sformatf("job %0d not eligible for early", id));
        if (!all_at_least(id, C_DLV)) fail($sformatf("job %0d early before every delivery", id));
        retire(id);
      end
    end
    if (xi_done_valid) begin
      id = job_of_trk(xi_done_class == PC_IO, xi_done_trk);
      stat_done++;
      if (xi_done_class != PC_IO && xi_done_class != PC_REPASS)
        fail("done report with a bad class");
      if (id < 0) begin
        fail("done report for no live job");
      end else begin
        if (!all_at_least(id, C_DONE)) fail($sformatf("job %0d done before every ack", id));
        retire(id);
      end
    end

    // timeouts, which the register block turns into a fence
    if (xi_timeout_valid) begin
      bit aged = 0;
      stat_timeout++;
      foreach (act_ids[k]) begin
        id = act_ids[k];
        if (j_core[id][xi_timeout_core] inside {C_PEND, C_TAKEN, C_DLV} && j_load[id] >= 0 &&
            cycle - j_load[id] >= TIMEOUT)
          aged = 1;
      end
      if (!aged) fail($sformatf("timeout for core %0d with no aged XI", xi_timeout_core));
      if (!ras_core_fence[xi_timeout_core]) begin
        foreach (act_ids[k]) begin
          id = act_ids[k];
          if (j_core[id][xi_timeout_core] inside {C_PEND, C_TAKEN, C_DLV}) begin
            j_fenced[id]++;
            if (j_fenced[id] == 2) stat_multi_timeout++;
          end
          if (j_core[id][xi_timeout_core] != C_NONE) stat_fenced_jobs++;
        end
        fence_core(xi_timeout_core);
        fenced_at[xi_timeout_core] = cycle;
        ras_core_fence[xi_timeout_core] <= 1'b1;
      end
    end
    if (stray_armed && xi_evt_valid && xi_evt_code == BL2_XI_EVT_STRAY_ACK) begin
      stray_events++;
      if (xi_evt_syndrome[BL2_XI_SYN_CORE_LSB+:4] != STRAY_CORE ||
          xi_evt_syndrome[BL2_XI_SYN_SLOT_LSB+:4] != STRAY_SLOT)
        fail($sformatf("stray ack event names core %0d slot %0d, expected core %0d slot %0d",
                       xi_evt_syndrome[BL2_XI_SYN_CORE_LSB+:4], xi_evt_syndrome[BL2_XI_SYN_SLOT_LSB+:4],
                       STRAY_CORE, STRAY_SLOT));
    end else begin
      if (xi_evt_valid && xi_evt_code != BL2_XI_EVT_TIMEOUT) fail("unexpected XI event");
      if (xi_evt_valid != xi_timeout_valid) fail("timeout event and report differ");
      if (xi_evt_valid && xi_evt_syndrome[BL2_XI_SYN_CORE_LSB+:4] != xi_timeout_core)
        fail("timeout event names another core than the report");
    end

    // Every core that still owes an ack when the time-out expires is fenced within a report
    // per core, whatever its number.
    foreach (act_ids[k]) begin
      id = act_ids[k];
      if (j_live[id] && !j_late[id] && j_load[id] >= 0 &&
          cycle - j_load[id] > TIMEOUT + FENCE_SLACK) begin
        for (int c = 0; c < CORES; c++) begin
          if (!j_late[id] && j_core[id][c] inside {C_PEND, C_TAKEN, C_DLV}) begin
            j_late[id] = 1;
            fail($sformatf("job %0d: core %0d owes an ack %0d cycles after the job started, not fenced",
                           id, c, cycle - j_load[id]));
          end
        end
      end
    end

    // job intake
    if (lfc_xi_valid && xi_job_ready_lfc) begin
      lfc_xi_valid <= 1'b0;
      j_load[lfc_drv_id] = cycle;
    end
    if (io_xi_valid && xi_job_ready_io) begin
      io_xi_valid <= 1'b0;
      j_load[io_drv_id] = cycle;
    end
    prune();

    drive_next();
  endtask

  task automatic drive_next();
    int id;

    // jobs
    if ((!lfc_xi_valid || xi_job_ready_lfc) && created < NJOBS + directed_jobs && has_free_trk(
            0
        ) && $urandom_range(
            0, 2
        ) == 0) begin
      new_job(0, id);
      lfc_drv_id = id;
      lfc_xi_valid <= 1'b1;
      lfc_xi_trk <= 6'(j_trk[id]);
      lfc_xi_kind <= j_kind[id][0];
      lfc_xi_ro <= j_ro[id];
      lfc_xi_line <= BL2_LINE_W'(LINE_BASE + id);
      for (int c = 0; c < CORES; c++) lfc_xi_vec[c] <= (j_core[id][c] == C_PEND);
    end
    if ((!io_xi_valid || xi_job_ready_io) && created < NJOBS && has_free_trk(
            1
        ) && $urandom_range(
            0, 5
        ) == 0) begin
      new_job(1, id);
      io_drv_id = id;
      io_xi_valid <= 1'b1;
      io_xi_trk <= 6'(j_trk[id]);
      io_xi_kind <= j_kind[id][0];
      io_xi_line <= BL2_LINE_W'(LINE_BASE + id);
      for (int c = 0; c < CORES; c++) io_xi_vec[c] <= (j_core[id][c] == C_PEND);
    end

    // Software clears a fence once the core is quiet again, which the model allows because
    // a fenced core holds nothing here.
    for (int c = 0; c < CORES; c++) begin
      if (fenced[c] && !silent(c) && cycle - fenced_at[c] > UNFENCE_AFTER) begin
        fenced[c] = 0;
        ras_core_fence[c] <= 1'b0;
      end
    end

    // core ports
    for (int c = 0; c < CORES; c++) begin
      bit deliver = 0;
      cif_xi_dlv[c] <= 1'b0;
      cif_xia_valid[c] <= 1'b0;
      if (fenced[c]) begin
        take_gate[c] <= 1'b0;
        continue;
      end
      if (creg_valid[c]) begin
        if (creg_wait[c] == 0) begin
          deliver = 1;
          creg_valid[c] = 0;
          cif_xi_dlv[c] <= 1'b1;
          dlv_pend[c] = creg_job[c];
          ack_q[c].push_back(creg_job[c]);
        end else begin
          creg_wait[c]--;
        end
      end
      // Another slice or a held grant can keep the register busy.
      take_gate[c] <= (!creg_valid[c] || deliver) && ($urandom_range(0, 4) != 0);
      if (ack_q[c].size() != 0 && !silent(c)) begin
        if (ack_wait[c] == 0) begin
          int slot;
          ack_job[c] = ack_q[c].pop_front();
          slot = j_slot[ack_job[c]];
          cif_xia_valid[c] <= 1'b1;
          cif_xia_slot[c*4+:4] <= 4'(slot);
          ack_wait[c] = $urandom_range(0, 8);
        end else begin
          ack_wait[c]--;
        end
      end
    end
  endtask

  // RESET UNDER TRAFFIC AND END OF TEST
  initial begin
    wait (created >= RESET_AT);
    @(negedge clk);
    rst_n = 1'b0;
    lfc_xi_valid = 1'b0;
    io_xi_valid = 1'b0;
    cif_xi_dlv = '0;
    cif_xia_valid = '0;
    take_gate = '0;
    flush_model();
    resets++;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    wait (created >= NJOBS && finished == created);
    repeat (200) @(posedge clk);
    if (u_dut.busy_q != '0) fail("job slots still busy after every job finished");
    if (stat_timeout == 0) fail("the silent cores never timed out");
    if (stat_multi_timeout == 0) fail("no job timed out on two cores");
    if (stat_early == 0) fail("no early response was seen");

    // One job to every core, the lowest and a middle one silent, the others quick: both
    // silent cores must be fenced by the first expiry.
    while (fenced.or() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    directed_silent = '0;
    directed_silent[0] = 1'b1;
    directed_silent[CORES/2] = 1'b1;
    directed = 1;
    directed_jobs = 1;
    wait (created == NJOBS + 1 && finished == created);
    if (j_fenced[NJOBS] != 2)
      fail($sformatf("directed job: %0d cores fenced by its time-out, expected 2", j_fenced[NJOBS]));
    repeat (50) @(posedge clk);

    // Stray ack
    // A quiet core acks a slot it was never sent. It must be logged once, with its core and
    // the slot it named. The core interface drops such acks ahead of the engine, so the
    // engine's own check that none arrives is turned off for this one ack.
    while (fenced[STRAY_CORE]) @(posedge clk);
    repeat (10) @(posedge clk);
    if (u_dut.busy_q != '0) fail("job slots busy before the stray ack");
    stray_armed = 1;
    $assertoff(0, u_dut.u_bl2_xi_chk.a_ack_outstanding);
    @(negedge clk);
    cif_xia_slot[STRAY_CORE*4+:4] = 4'(STRAY_SLOT);
    cif_xia_valid[STRAY_CORE] = 1'b1;
    repeat (20) @(posedge clk);
    $asserton(0, u_dut.u_bl2_xi_chk.a_ack_outstanding);
    stray_armed = 0;
    if (stray_events != 1) fail($sformatf("stray ack logged %0d times, expected once", stray_events));

    if (errors == 0) begin
      $display(
          "tb_xi: PASS, %0d jobs, %0d cycles, %0d done, %0d early, %0d timeouts, %0d jobs with a fenced core, %0d with two, %0d multi-core offers, %0d resets",
          created, cycle, stat_done, stat_early, stat_timeout, stat_fenced_jobs,
          stat_multi_timeout, stat_multi, resets);
    end else begin
      $display("tb_xi: FAIL, %0d errors", errors);
      $fatal(1, "tb_xi failed");
    end
    $finish;
  end

endmodule
