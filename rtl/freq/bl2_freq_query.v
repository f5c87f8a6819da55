// Requester's handling of R2_QUERY from the snoopers of other dies
module bl2_freq_query #(
    parameter integer LINKS = 3,
    parameter integer SEQ_W = 8
) (
    clk,
    rst_n,
    die_id,
    qry_valid,
    qry_match,
    qry_owed,
    qry_open,
    qry_seq,
    qry_answer,
    evt_valid,
    evt_syndrome,
    evt_take,
    evt_lost_n
);

  localparam integer LW = (LINKS > 0) ? LINKS : 1;

  input wire clk;
  input wire rst_n;
  input wire [1:0] die_id;
  input wire [LW-1:0] qry_valid;  // a query delivered on the link
  input wire [LW-1:0] qry_match;  // its tag, sequence and line bits name a broadcast of this slice
  input wire [LW-1:0] qry_owed;  // that broadcast has combined and waits for this die's final
  input wire [LW-1:0] qry_open;  // that broadcast has not combined yet
  input wire [LW*SEQ_W-1:0] qry_seq;
  output reg [LW-1:0] qry_answer;  // resend the combined response on the link
  output wire evt_valid;
  output wire [15:0] evt_syndrome;
  input wire evt_take;
  output reg [3:0] evt_lost_n;  // stray queries counted but not offered to the log

  integer l;

  // ANSWER OR DISCARD
  // A query for an open set is dropped quietly, because the combined response is still to come.
  reg [LW-1:0] stray;
  reg [1:0] stray_link;
  reg [SEQ_W-1:0] stray_seq;

  always @* begin
    for (l = 0; l < LW; l = l + 1) begin
      qry_answer[l] = qry_valid[l] && qry_match[l] && qry_owed[l];
      stray[l] = qry_valid[l] && !(qry_match[l] && (qry_owed[l] || qry_open[l]));
    end
    stray_link = 2'd0;
    stray_seq = {SEQ_W{1'b0}};
    for (l = LW - 1; l >= 0; l = l - 1) begin
      if (stray[l]) begin
        stray_link = l[1:0];
        stray_seq = qry_seq[l*SEQ_W+:SEQ_W];
      end
    end
  end

  // EVENT REGISTER
  // One stray query waits for the snooper's log port. The others of the cycle, and those that
  // arrive while it waits, are counted only.
  reg held_q;
  reg [1:0] link_q;
  reg [SEQ_W-1:0] seq_q;
  reg [2:0] stray_n;

  always @* begin
    stray_n = 3'd0;
    for (l = 0; l < LW; l = l + 1) stray_n = stray_n + {2'd0, stray[l]};
  end

  wire open_reg = !held_q || evt_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      link_q <= 2'd0;
      seq_q <= {SEQ_W{1'b0}};
      evt_lost_n <= 4'd0;
    end else begin
      evt_lost_n <= {1'b0, stray_n} - {3'd0, open_reg && (stray_n != 3'd0)};
      if (open_reg) begin
        held_q <= (stray != {LW{1'b0}});
        link_q <= stray_link;
        seq_q <= stray_seq;
      end
    end
  end

  wire [1:0] remote_die = die_id + link_q + 2'd1;

  assign evt_valid = held_q;
  assign evt_syndrome = {seq_q, 4'd0, remote_die, link_q};

endmodule
