// Every message one link end accepts is delivered once and in order by the other end
module bl2_link_order_chk #(
    parameter integer SLICES = 4,
    parameter integer DEPTH  = 256,  // messages in flight per region, at least the window
    parameter integer BOUND  = 4096  // cycles a region may hold messages with no delivery
) (
    input wire clk,
    input wire rst_n,
    input wire tx_up,
    input wire rx_up,
    input wire [SLICES-1:0] fab_r1_valid,
    input wire [SLICES*3-1:0] fab_r1_type,
    input wire [SLICES*256-1:0] fab_r1_data,
    input wire [SLICES-1:0] lnk_r1_ready,
    input wire [SLICES-1:0] fab_r2_valid,
    input wire [SLICES*3-1:0] fab_r2_type,
    input wire [SLICES*64-1:0] fab_r2_data,
    input wire [SLICES-1:0] lnk_r2_ready,
    input wire [SLICES-1:0] lnk_r1_dlv_valid,
    input wire [2:0] lnk_r1_dlv_type,
    input wire lnk_r1_dlv_beat,
    input wire [255:0] lnk_r1_dlv_data,
    input wire [SLICES-1:0] fab_r1_dlv_ready,
    input wire [SLICES-1:0] lnk_r2_dlv_valid,
    input wire [2:0] lnk_r2_dlv_type,
    input wire [63:0] lnk_r2_dlv_data,
    input wire [SLICES-1:0] fab_r2_dlv_ready
);

  `include "bl2_fabric.vh"

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer AGE_W = $clog2(BOUND + 1);
  localparam integer R1_W = 3 + 1 + 256;
  localparam integer R2_W = 3 + 64;

  // Messages are recorded while the sending end is up and emptied when it goes down. The far end
  // may come up a few cycles later than the sender, and a message taken in those cycles is still
  // delivered once it is up, as after a restart that follows a delivery stall. An end that goes
  // down takes the other down through link init, so a message dropped by either end is emptied
  // with the sender's queue.
  wire live = tx_up;

  // ACCEPTED MESSAGES
  // The link takes at most one slice per region and cycle.
  reg r1_take;
  reg [R1_W-1:0] r1_sent;
  reg r1_second_q;
  reg r2_take;
  reg [R2_W-1:0] r2_sent;
  integer slice;

  always @* begin
    r1_take = 1'b0;
    r1_sent = {R1_W{1'b0}};
    r2_take = 1'b0;
    r2_sent = {R2_W{1'b0}};
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      if (fab_r1_valid[slice] && lnk_r1_ready[slice]) begin
        r1_take = 1'b1;
        r1_sent = {fab_r1_type[slice*3+:3], r1_second_q, fab_r1_data[slice*256+:256]};
      end
      if (fab_r2_valid[slice] && lnk_r2_ready[slice]) begin
        r2_take = 1'b1;
        r2_sent = {fab_r2_type[slice*3+:3], fab_r2_data[slice*64+:64]};
      end
    end
  end

  wire r1_sent_last = (r1_sent[R1_W-1-:3] != R1_DATA) || r1_second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) r1_second_q <= 1'b0;
    else if (!live) r1_second_q <= 1'b0;
    else if (r1_take) r1_second_q <= !r1_sent_last;
  end

  // DELIVERIES
  wire r1_dlv = |(lnk_r1_dlv_valid & fab_r1_dlv_ready);
  wire r2_dlv = |(lnk_r2_dlv_valid & fab_r2_dlv_ready);
  wire [R1_W-1:0] r1_got = {lnk_r1_dlv_type, lnk_r1_dlv_beat, lnk_r1_dlv_data};
  wire [R2_W-1:0] r2_got = {lnk_r2_dlv_type, lnk_r2_dlv_data};

  // QUEUES
  reg [R1_W-1:0] r1_queue[0:DEPTH-1];
  reg [R2_W-1:0] r2_queue[0:DEPTH-1];
  reg [PTR_W:0] r1_wr_q;
  reg [PTR_W:0] r1_rd_q;
  reg [PTR_W:0] r2_wr_q;
  reg [PTR_W:0] r2_rd_q;
  reg [15:0] tags_q;  // data tags delivered and not yet paired with a data message
  reg [AGE_W-1:0] r1_age_q;
  reg [AGE_W-1:0] r2_age_q;

  wire r1_empty = (r1_wr_q == r1_rd_q);
  wire r2_empty = (r2_wr_q == r2_rd_q);
  wire r1_full = (r1_wr_q[PTR_W-1:0] == r1_rd_q[PTR_W-1:0]) && (r1_wr_q[PTR_W] != r1_rd_q[PTR_W]);
  wire r2_full = (r2_wr_q[PTR_W-1:0] == r2_rd_q[PTR_W-1:0]) && (r2_wr_q[PTR_W] != r2_rd_q[PTR_W]);
  wire [R1_W-1:0] r1_head = r1_queue[r1_rd_q[PTR_W-1:0]];
  wire [R2_W-1:0] r2_head = r2_queue[r2_rd_q[PTR_W-1:0]];
  wire r1_got_data_last = (lnk_r1_dlv_type == R1_DATA) && lnk_r1_dlv_beat;
  wire r2_got_tag = (lnk_r2_dlv_type == R2_DTAG);

  always @(posedge clk) begin
    if (live && r1_take && !r1_full) r1_queue[r1_wr_q[PTR_W-1:0]] <= r1_sent;
    if (live && r2_take && !r2_full) r2_queue[r2_wr_q[PTR_W-1:0]] <= r2_sent;
  end

  // PARKED DATA MESSAGE
  // The receiving link may set one data message aside until its tag comes, and deliver the
  // messages behind it meanwhile. It is delivered later, or dropped as a stray once a later data
  // message is delivered. The model moves the message aside when the delivery is the one after it.
  reg park_q;
  reg park_due_q;  // beat 0 of the parked message was delivered
  reg [R1_W-1:0] park_beat0_q;
  reg [R1_W-1:0] park_beat1_q;

  wire [PTR_W:0] r1_held = r1_wr_q - r1_rd_q;
  wire [R1_W-1:0] r1_second = r1_queue[r1_rd_q[PTR_W-1:0]+1'b1];
  wire [R1_W-1:0] r1_third = r1_queue[r1_rd_q[PTR_W-1:0]+2'd2];
  wire r1_head_data = (r1_head[R1_W-1-:3] == R1_DATA) && !r1_head[256];
  wire r1_from_park = park_due_q ? (r1_got == park_beat1_q) : (park_q && (r1_got == park_beat0_q));
  wire r1_from_head = !r1_from_park && !r1_empty && (r1_got == r1_head);
  wire r1_passing = !r1_from_park && !r1_from_head && !park_q && r1_head_data && (r1_held >= 3) &&
      (r1_got == r1_third) && (lnk_r1_dlv_type != R1_DATA);
  wire r1_got_first_data = (lnk_r1_dlv_type == R1_DATA) && !lnk_r1_dlv_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_q <= 1'b0;
      park_due_q <= 1'b0;
    end else if (!live) begin
      park_q <= 1'b0;
      park_due_q <= 1'b0;
    end else if (r1_dlv) begin
      if (r1_passing) begin
        park_q <= 1'b1;
        park_beat0_q <= r1_head;
        park_beat1_q <= r1_second;
      end else if (r1_from_park) begin
        park_due_q <= !park_due_q;
        if (park_due_q) park_q <= 1'b0;
      end else if (r1_from_head && r1_got_first_data) begin
        park_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_wr_q <= {(PTR_W + 1) {1'b0}};
      r1_rd_q <= {(PTR_W + 1) {1'b0}};
      r2_wr_q <= {(PTR_W + 1) {1'b0}};
      r2_rd_q <= {(PTR_W + 1) {1'b0}};
      tags_q <= 16'd0;
      r1_age_q <= {AGE_W{1'b0}};
      r2_age_q <= {AGE_W{1'b0}};
    end else if (!live) begin
      r1_wr_q <= {(PTR_W + 1) {1'b0}};
      r1_rd_q <= {(PTR_W + 1) {1'b0}};
      r2_wr_q <= {(PTR_W + 1) {1'b0}};
      r2_rd_q <= {(PTR_W + 1) {1'b0}};
      tags_q <= 16'd0;
      r1_age_q <= {AGE_W{1'b0}};
      r2_age_q <= {AGE_W{1'b0}};
    end else begin
      if (r1_take && !r1_full) r1_wr_q <= r1_wr_q + 1'b1;
      if (r2_take && !r2_full) r2_wr_q <= r2_wr_q + 1'b1;
      if (r1_dlv && r1_from_head) r1_rd_q <= r1_rd_q + 1'b1;
      else if (r1_dlv && r1_passing) r1_rd_q <= r1_rd_q + 2'd3;
      if (r2_dlv && !r2_empty) r2_rd_q <= r2_rd_q + 1'b1;
      tags_q <= tags_q + (r2_dlv && r2_got_tag) - (r1_dlv && r1_got_data_last);

      if (r1_dlv || r1_empty) r1_age_q <= {AGE_W{1'b0}};
      else if (r1_age_q != BOUND[AGE_W-1:0]) r1_age_q <= r1_age_q + 1'b1;
      if (r2_dlv || r2_empty) r2_age_q <= {AGE_W{1'b0}};
      else if (r2_age_q != BOUND[AGE_W-1:0]) r2_age_q <= r2_age_q + 1'b1;
    end
  end

  // ORDER
  a_r1_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(live && r1_dlv) || r1_from_park || r1_from_head || r1_passing)
  else $error("bl2_link_order: region 1 delivered a beat that is not the next one accepted");

  a_r2_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(live && r2_dlv) || (!r2_empty && (r2_got == r2_head)))
  else $error("bl2_link_order: region 2 delivered a message that is not the next one accepted");

  a_data_after_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(live && r1_dlv && (lnk_r1_dlv_type == R1_DATA)) || (tags_q != 16'd0) || (r2_dlv && r2_got_tag))
  else $error("bl2_link_order: data message delivered ahead of its data tag");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) !(live && ((r1_take && r1_full) || (r2_take && r2_full))))
  else $error("bl2_link_order: more than %0d messages in flight", DEPTH);

  // PROGRESS
  a_r1_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) r1_age_q != BOUND[AGE_W-1:0])
  else $error("bl2_link_order: region 1 delivered nothing for %0d cycles", BOUND);

  a_r2_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) r2_age_q != BOUND[AGE_W-1:0])
  else $error("bl2_link_order: region 2 delivered nothing for %0d cycles", BOUND);

endmodule
