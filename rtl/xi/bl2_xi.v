// Cross-interrogate engine of one slice, with fan-out by core vector and ack collection
module bl2_xi #(
    parameter integer CORES = 16,
    parameter integer TRK_W = 6,
    parameter integer TO_W  = 16
) (
    clk,
    rst_n,
    ras_core_fence,
    ras_to_xi,
    lfc_xi_valid,
    lfc_xi_trk,
    lfc_xi_vec,
    lfc_xi_kind,
    lfc_xi_ro,
    lfc_xi_line,
    xi_job_ready_lfc,
    io_xi_valid,
    io_xi_trk,
    io_xi_vec,
    io_xi_kind,
    io_xi_line,
    xi_job_ready_io,
    xi_out_valid,
    xi_out_slot,
    xi_out_kind,
    xi_out_line,
    cif_xi_take,
    cif_xi_dlv,
    cif_xia_valid,
    cif_xia_slot,
    xi_done_valid,
    xi_done_class,
    xi_done_trk,
    xi_early_valid,
    xi_early_class,
    xi_early_trk,
    xi_timeout_valid,
    xi_timeout_core,
    xi_evt_valid,
    xi_evt_code,
    xi_evt_addr,
    xi_evt_syndrome
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_pass.vh"
  `include "bl2_regs.vh"

  localparam integer SLOTS = BL2_XI_SLOTS;
  localparam integer SLOT_W = BL2_XI_SLOT_W;
  localparam integer CORE_W = 4;

  input wire clk;
  input wire rst_n;
  input wire [CORES-1:0] ras_core_fence;
  input wire [TO_W-1:0] ras_to_xi;  // zero disables the timeout
  input wire lfc_xi_valid;
  input wire [TRK_W-1:0] lfc_xi_trk;
  input wire [CORES-1:0] lfc_xi_vec;
  input wire lfc_xi_kind;
  input wire lfc_xi_ro;  // only read-only copies are invalidated
  input wire [BL2_LINE_W-1:0] lfc_xi_line;
  output wire xi_job_ready_lfc;
  input wire io_xi_valid;
  input wire [TRK_W-1:0] io_xi_trk;
  input wire [CORES-1:0] io_xi_vec;
  input wire io_xi_kind;
  input wire [BL2_LINE_W-1:0] io_xi_line;
  output wire xi_job_ready_io;
  output wire [CORES-1:0] xi_out_valid;
  output wire [SLOT_W-1:0] xi_out_slot;
  output wire xi_out_kind;
  output wire [BL2_LINE_W-1:0] xi_out_line;
  input wire [CORES-1:0] cif_xi_take;
  input wire [CORES-1:0] cif_xi_dlv;
  input wire [CORES-1:0] cif_xia_valid;
  input wire [CORES*SLOT_W-1:0] cif_xia_slot;
  output wire xi_done_valid;
  output wire [2:0] xi_done_class;
  output wire [TRK_W-1:0] xi_done_trk;
  output wire xi_early_valid;
  output wire [2:0] xi_early_class;
  output wire [TRK_W-1:0] xi_early_trk;
  output wire xi_timeout_valid;
  output wire [CORE_W-1:0] xi_timeout_core;
  output wire xi_evt_valid;
  output wire [7:0] xi_evt_code;
  output wire [BL2_PA_W-1:0] xi_evt_addr;
  output wire [15:0] xi_evt_syndrome;

  // JOB SLOTS
  reg [SLOTS-1:0] busy_q;
  reg [2:0] class_q[0:SLOTS-1];  // owner class, as in pass results
  reg [TRK_W-1:0] trk_q[0:SLOTS-1];
  reg [SLOTS-1:0] kind_q;
  reg [SLOTS-1:0] ro_q;
  reg [BL2_LINE_W-1:0] line_q[0:SLOTS-1];
  reg [CORES-1:0] pend_q[0:SLOTS-1];  // still to be offered
  reg [CORES-1:0] out_q[0:SLOTS-1];  // taken, ack not yet in
  reg [CORES-1:0] undlv_q[0:SLOTS-1];  // not yet accepted at the core port
  reg [SLOTS-1:0] early_q;  // early response already reported
  reg [TO_W-1:0] timer_q[0:SLOTS-1];
  reg [CORES-1:0] to_miss_q[0:SLOTS-1];  // timed out, not yet reported

  // OFFER REGISTER
  reg [CORES-1:0] off_vec_q;
  reg [SLOT_W-1:0] off_slot_q;
  reg off_kind_q;
  reg [BL2_LINE_W-1:0] off_line_q;

  // HANDED XIS PER CORE
  // The delivery notice comes one cycle after the core took the XI. By then the
  // core's output register may already hold the next one from this slice, and the
  // two latest handed slots are kept in order.
  reg [CORES-1:0] hand0_valid_q;
  reg [CORES-1:0] hand1_valid_q;
  reg [SLOT_W-1:0] hand0_slot_q[0:CORES-1];
  reg [SLOT_W-1:0] hand1_slot_q[0:CORES-1];

  integer s;
  integer c;

  // FENCE
  // The fence is quasi-static and is taken through a flop. Every use starts one
  // cycle after the register block sets it.
  reg [CORES-1:0] fence_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fence_q <= {CORES{1'b0}};
    else fence_q <= ras_core_fence;
  end

  // JOB INTAKE
  wire [SLOTS-1:0] free_vec = ~busy_q;
  wire [SLOTS-1:0] free_first = free_vec & (~free_vec + 1'b1);
  wire [SLOTS-1:0] free_rest = free_vec & ~free_first;
  wire [SLOTS-1:0] free_second = free_rest & (~free_rest + 1'b1);
  wire have_one = (free_first != {SLOTS{1'b0}});
  wire have_two = (free_second != {SLOTS{1'b0}});

  // With one slot left only the source that has the turn may load, and neither ready depends on
  // the other source's valid. The turn stays with a source that waits and passes once it has
  // loaded or stops asking, so that slots freed in step with the other source's turns cannot
  // keep a waiting job out.
  reg io_turn_q;

  assign xi_job_ready_lfc = have_two || (have_one && !io_turn_q);
  assign xi_job_ready_io = have_two || (have_one && io_turn_q);

  wire lfc_load = lfc_xi_valid && xi_job_ready_lfc;
  wire io_load = io_xi_valid && xi_job_ready_io;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) io_turn_q <= 1'b0;
    else if (io_turn_q) io_turn_q <= io_xi_valid && !io_load;
    else io_turn_q <= !(lfc_xi_valid && !lfc_load);
  end
  wire [SLOTS-1:0] lfc_slot_oh = lfc_load ? free_first : {SLOTS{1'b0}};
  wire [SLOTS-1:0] io_slot_oh = io_load ? (lfc_load ? free_second : free_first) : {SLOTS{1'b0}};

  // TAKES, DELIVERIES AND ACKS
  wire [CORES-1:0] take = cif_xi_take & off_vec_q & ~fence_q;
  reg [CORES-1:0] pend_next[0:SLOTS-1];
  reg [CORES-1:0] out_next[0:SLOTS-1];
  reg [CORES-1:0] undlv_next[0:SLOTS-1];
  reg [CORES-1:0] bad_ack;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      pend_next[s] = pend_q[s];
      out_next[s] = out_q[s];
      undlv_next[s] = undlv_q[s];
      if (off_slot_q == s[SLOT_W-1:0]) begin
        pend_next[s] = pend_next[s] & ~take;
        out_next[s] = out_next[s] | take;
      end
    end
    bad_ack = {CORES{1'b0}};
    for (c = 0; c < CORES; c = c + 1) begin
      if (cif_xi_dlv[c] && hand0_valid_q[c]) undlv_next[hand0_slot_q[c]][c] = 1'b0;
      if (cif_xia_valid[c] && !fence_q[c]) begin
        if (out_q[cif_xia_slot[c*SLOT_W+:SLOT_W]][c]) begin
          out_next[cif_xia_slot[c*SLOT_W+:SLOT_W]][c] = 1'b0;
          undlv_next[cif_xia_slot[c*SLOT_W+:SLOT_W]][c] = 1'b0;
        end else begin
          bad_ack[c] = 1'b1;
        end
      end
    end
    // A fenced core is treated as if it had acked everything.
    for (s = 0; s < SLOTS; s = s + 1) begin
      pend_next[s] = pend_next[s] & ~fence_q;
      out_next[s] = out_next[s] & ~fence_q;
      undlv_next[s] = undlv_next[s] & ~fence_q;
    end
  end

  // NEXT OFFER
  // The offer moves to another job every cycle when one is waiting, and a core that
  // is slow to take its XI does not hold up the XIs of other cores. The choice uses
  // registered state only, and this cycle's takes just trim the current job's
  // vector when no other job waits. The takes come late through the core interface,
  // so they are applied after the current job's slot is selected.
  wire cur_valid = (off_vec_q != {CORES{1'b0}});
  reg [SLOTS-1:0] other_req;
  reg [CORES-1:0] cur_pend;

  always @(*) begin
    cur_pend = {CORES{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      other_req[s] = busy_q[s] && ((pend_q[s] & ~fence_q) != {CORES{1'b0}}) &&
          !(cur_valid && (off_slot_q == s[SLOT_W-1:0]));
      if (cur_valid && (off_slot_q == s[SLOT_W-1:0])) cur_pend = pend_q[s] & ~fence_q;
    end
  end

  wire [CORES-1:0] cur_vec = cur_pend & ~take;

  wire [SLOTS-1:0] offer_grant;
  wire offer_adv = (other_req != {SLOTS{1'b0}});

  bl2_rr_arb #(
      .N(SLOTS)
  ) u_offer_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (other_req),
      .adv  (offer_adv),
      .grant(offer_grant)
  );

  reg [SLOT_W-1:0] offer_slot;
  reg [CORES-1:0] offer_vec;
  reg offer_kind;
  reg [BL2_LINE_W-1:0] offer_line;

  // A job that arrives while nothing else is offered or waiting is offered in its intake cycle.
  // A snoop job goes ahead of an LFC job that arrives with it.
  wire [SLOTS-1:0] load_oh = io_load ? io_slot_oh : lfc_slot_oh;
  wire [CORES-1:0] load_vec = (io_load ? io_xi_vec : lfc_xi_vec) & ~fence_q;
  wire load_offer = (io_load || lfc_load) && (cur_vec == {CORES{1'b0}}) && (load_vec != {CORES{1'b0}});
  reg [SLOT_W-1:0] load_slot;

  always @(*) begin
    load_slot = {SLOT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (load_oh[s]) load_slot = load_slot | s[SLOT_W-1:0];
    end
  end

  always @(*) begin
    offer_slot = {SLOT_W{1'b0}};
    offer_vec = {CORES{1'b0}};
    offer_kind = 1'b0;
    offer_line = {BL2_LINE_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (offer_grant[s]) begin
        offer_slot = offer_slot | s[SLOT_W-1:0];
        offer_vec = offer_vec | (pend_q[s] & ~fence_q);
        offer_kind = offer_kind | kind_q[s];
        offer_line = offer_line | line_q[s];
      end
    end
    if (!offer_adv) begin
      offer_slot = off_slot_q;
      offer_vec = cur_vec;
      offer_kind = off_kind_q;
      offer_line = off_line_q;
      if (load_offer) begin
        offer_slot = load_slot;
        offer_vec = load_vec;
        offer_kind = io_load ? io_xi_kind : lfc_xi_kind;
        offer_line = io_load ? io_xi_line : lfc_xi_line;
      end
    end
  end

  // COMPLETION
  // A job completes on the state it takes at the next edge, so the ack that arrives now is
  // reported in the next cycle. A take only moves a core of the offered job from pending to
  // outstanding, so the decision leaves the takes out and sees the slots and the acks alone.
  reg [SLOTS-1:0] cpl;
  reg [SLOTS-1:0] elig;
  reg [CORES-1:0] acked[0:SLOTS-1];
  reg [CORES-1:0] left[0:SLOTS-1];

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      for (c = 0; c < CORES; c = c + 1) begin
        acked[s][c] = cif_xia_valid[c] && (cif_xia_slot[c*SLOT_W+:SLOT_W] == s[SLOT_W-1:0]);
      end
      left[s] = (pend_q[s] | (out_q[s] & ~acked[s])) & ~fence_q;
      cpl[s] = busy_q[s] && (left[s] == {CORES{1'b0}});
      elig[s] = busy_q[s] && !cpl[s] && !early_q[s] && (kind_q[s] == XI_INV) && ro_q[s] &&
          (undlv_q[s] == {CORES{1'b0}});
    end
  end

  wire [SLOTS-1:0] done_req = cpl & ~early_q;
  wire [SLOTS-1:0] done_oh = done_req & (~done_req + 1'b1);
  wire [SLOTS-1:0] early_oh = elig & (~elig + 1'b1);
  wire [SLOTS-1:0] release_vec = done_oh | (cpl & early_q);

  reg [2:0] done_class;
  reg [TRK_W-1:0] done_trk;
  reg [2:0] early_class;
  reg [TRK_W-1:0] early_trk;

  always @(*) begin
    done_class = 3'd0;
    done_trk = {TRK_W{1'b0}};
    early_class = 3'd0;
    early_trk = {TRK_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (done_oh[s]) begin
        done_class = done_class | class_q[s];
        done_trk = done_trk | trk_q[s];
      end
      if (early_oh[s]) begin
        early_class = early_class | class_q[s];
        early_trk = early_trk | trk_q[s];
      end
    end
  end

  // TIMEOUT
  // An expired job keeps the cores that still owed an ack, and they are reported one per
  // cycle. A core drops out when its ack comes in or its fence takes effect, so only cores
  // that never answered are fenced. The fence returns through the register block a few
  // cycles after the report, and until then the sent mask keeps another expired job of this
  // slice from reporting the same core again.
  reg  [SLOTS-1:0] to_fire;
  reg  [SLOTS-1:0] to_any;
  reg  [CORES-1:0] to_left[0:SLOTS-1];
  reg  [CORES-1:0] to_sent_q;
  reg  [CORES-1:0] to_cores;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      to_fire[s] = busy_q[s] && (ras_to_xi != {TO_W{1'b0}}) && (timer_q[s] >= ras_to_xi) &&
          ((pend_q[s] | out_q[s]) != {CORES{1'b0}});
      to_left[s] = to_miss_q[s] & (pend_q[s] | out_q[s]) & ~fence_q & ~to_sent_q;
      to_any[s] = (to_left[s] != {CORES{1'b0}});
    end
  end

  wire [SLOTS-1:0] to_oh = to_any & (~to_any + 1'b1);

  always @(*) begin
    to_cores = {CORES{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (to_oh[s]) to_cores = to_cores | to_left[s];
    end
  end

  wire [CORES-1:0] to_core_oh = to_cores & (~to_cores + 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) to_sent_q <= {CORES{1'b0}};
    else to_sent_q <= (to_sent_q & ~fence_q) | to_core_oh;
  end
  reg [CORE_W-1:0] to_core;
  reg [SLOT_W-1:0] to_slot;
  reg [BL2_LINE_W-1:0] to_line;
  reg [CORE_W-1:0] bad_core;
  reg [SLOT_W-1:0] bad_slot;
  wire [CORES-1:0] bad_oh = bad_ack & (~bad_ack + 1'b1);

  always @(*) begin
    to_core = {CORE_W{1'b0}};
    bad_core = {CORE_W{1'b0}};
    bad_slot = {SLOT_W{1'b0}};
    for (c = 0; c < CORES; c = c + 1) begin
      if (to_core_oh[c]) to_core = to_core | c[CORE_W-1:0];
      if (bad_oh[c]) begin
        bad_core = bad_core | c[CORE_W-1:0];
        bad_slot = bad_slot | cif_xia_slot[c*SLOT_W+:SLOT_W];
      end
    end
    to_slot = {SLOT_W{1'b0}};
    to_line = {BL2_LINE_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (to_oh[s]) begin
        to_slot = to_slot | s[SLOT_W-1:0];
        to_line = to_line | line_q[s];
      end
    end
  end

  // SLOT STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {SLOTS{1'b0}};
      kind_q <= {SLOTS{1'b0}};
      ro_q <= {SLOTS{1'b0}};
      early_q <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        class_q[s] <= PC_REPASS;
        trk_q[s] <= {TRK_W{1'b0}};
        line_q[s] <= {BL2_LINE_W{1'b0}};
        pend_q[s] <= {CORES{1'b0}};
        out_q[s] <= {CORES{1'b0}};
        undlv_q[s] <= {CORES{1'b0}};
        to_miss_q[s] <= {CORES{1'b0}};
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (lfc_slot_oh[s] || io_slot_oh[s]) begin
          busy_q[s] <= 1'b1;
          class_q[s] <= io_slot_oh[s] ? PC_IO : PC_REPASS;
          trk_q[s] <= io_slot_oh[s] ? io_xi_trk : lfc_xi_trk;
          kind_q[s] <= io_slot_oh[s] ? io_xi_kind : lfc_xi_kind;
          // I/O jobs never take the early response.
          ro_q[s] <= !io_slot_oh[s] && lfc_xi_ro;
          line_q[s] <= io_slot_oh[s] ? io_xi_line : lfc_xi_line;
          pend_q[s] <= (io_slot_oh[s] ? io_xi_vec : lfc_xi_vec) & ~fence_q;
          out_q[s] <= {CORES{1'b0}};
          undlv_q[s] <= (io_slot_oh[s] ? io_xi_vec : lfc_xi_vec) & ~fence_q;
          early_q[s] <= 1'b0;
          to_miss_q[s] <= {CORES{1'b0}};
        end else begin
          pend_q[s] <= pend_next[s];
          out_q[s] <= out_next[s];
          undlv_q[s] <= undlv_next[s];
          if (release_vec[s]) busy_q[s] <= 1'b0;
          if (early_oh[s]) early_q[s] <= 1'b1;
          to_miss_q[s] <= (to_left[s] & ~(to_oh[s] ? to_core_oh : {CORES{1'b0}})) |
              (to_fire[s] ? (pend_q[s] | out_q[s]) & ~fence_q : {CORES{1'b0}});
        end
      end
    end
  end

  // TIMERS
  // A free slot holds its timer at zero, and loading a job does not touch it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) timer_q[s] <= {TO_W{1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (!busy_q[s] || to_fire[s]) timer_q[s] <= {TO_W{1'b0}};
        else timer_q[s] <= timer_q[s] + 1'b1;
      end
    end
  end

  // OFFER AND HANDED XIS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_vec_q <= {CORES{1'b0}};
      off_slot_q <= {SLOT_W{1'b0}};
      off_kind_q <= 1'b0;
      off_line_q <= {BL2_LINE_W{1'b0}};
      hand0_valid_q <= {CORES{1'b0}};
      hand1_valid_q <= {CORES{1'b0}};
      for (c = 0; c < CORES; c = c + 1) begin
        hand0_slot_q[c] <= {SLOT_W{1'b0}};
        hand1_slot_q[c] <= {SLOT_W{1'b0}};
      end
    end else begin
      off_vec_q <= offer_vec;
      off_slot_q <= offer_slot;
      off_kind_q <= offer_kind;
      off_line_q <= offer_line;
      for (c = 0; c < CORES; c = c + 1) begin
        if (fence_q[c]) begin
          hand0_valid_q[c] <= 1'b0;
          hand1_valid_q[c] <= 1'b0;
        end else if (cif_xi_dlv[c] && hand0_valid_q[c]) begin
          hand0_valid_q[c] <= hand1_valid_q[c] || take[c];
          hand0_slot_q[c] <= hand1_valid_q[c] ? hand1_slot_q[c] : off_slot_q;
          hand1_valid_q[c] <= hand1_valid_q[c] && take[c];
          hand1_slot_q[c] <= off_slot_q;
        end else if (take[c]) begin
          hand0_valid_q[c] <= 1'b1;
          hand1_valid_q[c] <= hand0_valid_q[c];
          if (!hand0_valid_q[c]) hand0_slot_q[c] <= off_slot_q;
          else hand1_slot_q[c] <= off_slot_q;
        end
      end
    end
  end

  assign xi_out_valid = off_vec_q & ~fence_q;
  assign xi_out_slot = off_slot_q;
  assign xi_out_kind = off_kind_q;
  assign xi_out_line = off_line_q;

  // REPORTS
  reg done_valid_q;
  reg [2:0] done_class_q;
  reg [TRK_W-1:0] done_trk_q;
  reg early_valid_q;
  reg [2:0] early_class_q;
  reg [TRK_W-1:0] early_trk_q;
  reg to_valid_q;
  reg [CORE_W-1:0] to_core_q;
  reg evt_valid_q;
  reg [7:0] evt_code_q;
  reg [BL2_PA_W-1:0] evt_addr_q;
  reg [15:0] evt_syndrome_q;
  wire to_report = (to_core_oh != {CORES{1'b0}});
  wire bad_report = (bad_ack != {CORES{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_class_q <= 3'd0;
      done_trk_q <= {TRK_W{1'b0}};
      early_valid_q <= 1'b0;
      early_class_q <= 3'd0;
      early_trk_q <= {TRK_W{1'b0}};
      to_valid_q <= 1'b0;
      to_core_q <= {CORE_W{1'b0}};
      evt_valid_q <= 1'b0;
      evt_code_q <= 8'd0;
      evt_addr_q <= {BL2_PA_W{1'b0}};
      evt_syndrome_q <= 16'd0;
    end else begin
      done_valid_q <= (done_oh != {SLOTS{1'b0}});
      done_class_q <= done_class;
      done_trk_q <= done_trk;
      early_valid_q <= (early_oh != {SLOTS{1'b0}});
      early_class_q <= early_class;
      early_trk_q <= early_trk;
      to_valid_q <= to_report;
      to_core_q <= to_core;

      // A timeout is logged ahead of a stray ack in the same cycle.
      evt_valid_q <= to_report || bad_report;
      evt_syndrome_q <= 16'd0;
      if (to_report) begin
        evt_code_q <= BL2_XI_EVT_TIMEOUT;
        evt_addr_q <= {to_line, {BL2_LINE_OFF_W{1'b0}}};
        evt_syndrome_q[BL2_XI_SYN_SLOT_LSB+:SLOT_W] <= to_slot;
        evt_syndrome_q[BL2_XI_SYN_CORE_LSB+:CORE_W] <= to_core;
      end else if (bad_report) begin
        evt_code_q <= BL2_XI_EVT_STRAY_ACK;
        evt_addr_q <= {BL2_PA_W{1'b0}};
        evt_syndrome_q[BL2_XI_SYN_SLOT_LSB+:SLOT_W] <= bad_slot;
        evt_syndrome_q[BL2_XI_SYN_CORE_LSB+:CORE_W] <= bad_core;
      end
    end
  end

  assign xi_done_valid = done_valid_q;
  assign xi_done_class = done_class_q;
  assign xi_done_trk = done_trk_q;
  assign xi_early_valid = early_valid_q;
  assign xi_early_class = early_class_q;
  assign xi_early_trk = early_trk_q;
  assign xi_timeout_valid = to_valid_q;
  assign xi_timeout_core = to_core_q;
  assign xi_evt_valid = evt_valid_q;
  assign xi_evt_code = evt_code_q;
  assign xi_evt_addr = evt_addr_q;
  assign xi_evt_syndrome = evt_syndrome_q;

endmodule
