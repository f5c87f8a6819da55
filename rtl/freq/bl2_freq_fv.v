// Fairness interlock of one slice's requester: FV token, FV table and the holds they impose
module bl2_freq_fv #(
    parameter integer LINKS = 3,
    parameter integer NTRK = 56
) (
    clk,
    rst_n,
    die_id,
    ras_to_fv,
    trk_line,
    rej_valid,
    rej_trk,
    end_vec,
    snp_fv_valid,
    snp_fv_link,
    snp_fv_rtag,
    snp_fv_line,
    snp_cr_valid,
    snp_cr_link,
    snp_cr_rtag,
    snp_cr_reject,
    fv_token,
    fv_waiting,
    fv_block,
    fv_admit_hold,
    fv_exp_valid,
    fv_exp_take,
    fv_exp_link,
    fv_exp_line
);

  `include "bl2_defs.vh"
  `include "bl2_fabric.vh"
  `include "bl2_regs.vh"

  localparam integer LW = (LINKS > 0) ? LINKS : 1;
  localparam integer TRK_W = BL2_TRK_ID_W;

  input wire clk;
  input wire rst_n;
  input wire [BL2_DIE_W-1:0] die_id;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BL2_TO_W-1:0] ras_to_fv;  // counted in quarters, so bits [1:0] are not used
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NTRK*BL2_LINE_W-1:0] trk_line;
  input wire rej_valid;  // combined as a reject, will retry
  input wire [TRK_W-1:0] rej_trk;
  input wire [NTRK-1:0] end_vec;  // request completed, failed or replaced
  input wire snp_fv_valid;  // FV broadcast taken by this slice's snooper
  input wire [1:0] snp_fv_link;
  input wire [FB_RTAG_W-1:0] snp_fv_rtag;
  input wire [BL2_LINE_W-1:0] snp_fv_line;
  input wire snp_cr_valid;  // combined response or NOTICE copy taken by the snooper
  input wire [1:0] snp_cr_link;
  input wire [FB_RTAG_W-1:0] snp_cr_rtag;
  input wire snp_cr_reject;
  output wire [NTRK-1:0] fv_token;  // one-hot holder
  output wire [NTRK-1:0] fv_waiting;
  output reg [NTRK-1:0] fv_block;
  output wire fv_admit_hold;
  output reg fv_exp_valid;
  input wire fv_exp_take;
  output reg [1:0] fv_exp_link;
  output reg [BL2_LINE_W-1:0] fv_exp_line;

  integer t;
  integer l;

  // REJECTED REQUESTS IN ORDER
  // A tracker joins the queue at its first reject and leaves it when its request ends. The head
  // holds the FV token. A head whose request has ended is popped without taking the token, so
  // that no entry can keep the queue stuck.
  reg [NTRK-1:0] waiting_q;
  wire [TRK_W-1:0] head;
  wire queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_full;  // every tracker is queued at most once
  wire [$clog2(NTRK+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire join_queue = rej_valid && !waiting_q[rej_trk];
  wire head_ended = !queue_empty && !waiting_q[head];

  bl2_fifo #(
      .DEPTH(NTRK),
      .WIDTH(TRK_W)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .push(join_queue),
      .wdata(rej_trk),
      .pop(head_ended),
      .rdata(head),
      .full(queue_full),
      .empty(queue_empty),
      .count(queue_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= {NTRK{1'b0}};
    end else begin
      waiting_q <= waiting_q & ~end_vec;
      if (join_queue) waiting_q[rej_trk] <= 1'b1;
    end
  end

  // FV TOKEN
  // The token is taken from a register of the queue head, one cycle after the head changes,
  // because the head read is too slow to feed the broadcast pick in the same cycle. A tracker
  // whose request ended in that cycle is no longer waiting, so it cannot hold the token.
  reg [NTRK-1:0] token_q;  // one-hot head

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q <= {NTRK{1'b0}};
    end else begin
      for (t = 0; t < NTRK; t = t + 1) token_q[t] <= !queue_empty && (head == t[TRK_W-1:0]);
    end
  end

  assign fv_token = token_q & waiting_q;
  wire fv_token_valid = (fv_token != {NTRK{1'b0}});
  assign fv_waiting = waiting_q;

  // FV TABLE
  // One entry per link, that is per other die. A new FV broadcast from the die replaces its
  // entry, since each slice of that die has one FV request at a time.
  reg [LW-1:0] ent_valid_q;
  reg [BL2_LINE_W-1:0] ent_line_q[0:LW-1];
  reg [FB_RTAG_W-1:0] ent_rtag_q[0:LW-1];
  reg [2:0] ent_quarter_q[0:LW-1];

  // One prescaler ticks every quarter of TO_FV, so an entry expires after three to four quarters.
  reg [BL2_TO_W-3:0] tick_q;
  wire tick = (tick_q >= ras_to_fv[BL2_TO_W-1:2]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tick_q <= {(BL2_TO_W - 2) {1'b0}};
    else if (tick) tick_q <= {(BL2_TO_W - 2) {1'b0}};
    else tick_q <= tick_q + 1'b1;
  end

  // Lowest expired entry, logged before it is cleared
  always @* begin
    fv_exp_valid = 1'b0;
    fv_exp_link = 2'd0;
    fv_exp_line = {BL2_LINE_W{1'b0}};
    for (l = LW - 1; l >= 0; l = l - 1) begin
      if (ent_valid_q[l] && (ent_quarter_q[l] == 3'd4)) begin
        fv_exp_valid = 1'b1;
        fv_exp_link = l[1:0];
        fv_exp_line = ent_line_q[l];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q <= {LW{1'b0}};
      for (l = 0; l < LW; l = l + 1) begin
        ent_line_q[l] <= {BL2_LINE_W{1'b0}};
        ent_rtag_q[l] <= {FB_RTAG_W{1'b0}};
        ent_quarter_q[l] <= 3'd0;
      end
    end else begin
      for (l = 0; l < LW; l = l + 1) begin
        if (tick && ent_valid_q[l] && (ent_quarter_q[l] != 3'd4))
          ent_quarter_q[l] <= ent_quarter_q[l] + 3'd1;

        // cleared by the request's non-reject combined response or its NOTICE copy
        if (snp_cr_valid && (snp_cr_link == l[1:0]) && !snp_cr_reject &&
            (snp_cr_rtag == ent_rtag_q[l]))
          ent_valid_q[l] <= 1'b0;

        // expiry
        if (fv_exp_take && (fv_exp_link == l[1:0])) ent_valid_q[l] <= 1'b0;

        // set
        if (snp_fv_valid && (snp_fv_link == l[1:0])) begin
          ent_valid_q[l] <= 1'b1;
          ent_line_q[l] <= snp_fv_line;
          ent_rtag_q[l] <= snp_fv_rtag;
          ent_quarter_q[l] <= 3'd0;
        end
      end
    end
  end

  // HOLDS
  // A tracker on the line of a valid entry neither starts nor rebroadcasts, unless it holds the
  // token and its die is lower than the entry's, since both requests then carry FV.
  reg [1:0] entry_die;

  always @* begin
    for (t = 0; t < NTRK; t = t + 1) begin
      fv_block[t] = 1'b0;
      for (l = 0; l < LW; l = l + 1) begin
        entry_die = die_id + l[1:0] + 2'd1;
        if (ent_valid_q[l] && (ent_line_q[l] == trk_line[t*BL2_LINE_W+:BL2_LINE_W]) &&
            !(fv_token[t] && (die_id < entry_die)))
          fv_block[t] = 1'b1;
      end
    end
  end

  assign fv_admit_hold = (ent_valid_q != {LW{1'b0}}) || fv_token_valid;

endmodule
