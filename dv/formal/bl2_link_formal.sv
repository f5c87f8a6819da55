// Proof harness of two facing links joined by channels that may flip, drop or duplicate flits
module bl2_link_formal #(
    parameter integer FAULTS   = 2,   // faults allowed on the four channels together
    parameter integer TO_LINK  = 12,  // link ack time-out, cycles
    parameter integer REPLAY   = 16,  // replay limit
    parameter integer STALL    = 2,   // cycles a receiving slice may hold its ready low
    parameter integer DEPTH    = 8,   // checker queue, beats per region
    parameter integer BOUND    = 16,  // cycles a region may hold messages with no delivery
    parameter integer OPENING  = 0,   // cycles of link init with no faults and no messages
    parameter integer R1_FLIT_W = 47 + 256 + 32,
    parameter integer R2_FLIT_W = 47 + 64
) (
    input wire clk,
    input wire any_r1_valid,
    input wire any_r1_data,  // region-1 message is a data message, else a broadcast
    input wire any_r2_valid,
    input wire any_r2_tag,  // region-2 message is a data tag, else a partial response
    input wire any_r1_ready,
    input wire any_r2_ready,
    input wire [3:0] any_drop,  // per channel: {die 1 region 2, die 1 region 1, die 0 region 2, die 0 region 1}
    input wire [3:0] any_dup,
    input wire [3:0] any_flip,
    input wire [15:0] any_flip_bit
);

  `include "bl2_defs.vh"
  `include "bl2_fabric.vh"

  // RESET
  reg [1:0] reset_count = 2'd0;
  wire rst_n = (reset_count == 2'd3);

  always @(posedge clk) begin
    if (!rst_n) reset_count <= reset_count + 1'b1;
  end

  // OPENING
  // A task may start from the state that link init leaves after OPENING cycles with no faults
  // and no messages. The solver's inputs take over from then.
  reg [7:0] cycle_q = 8'd0;
  wire opening = (cycle_q < OPENING);

  always @(posedge clk) begin
    if (cycle_q != 8'hff) cycle_q <= cycle_q + 1'b1;
  end

  wire [3:0] drop = opening ? 4'd0 : any_drop;
  wire [3:0] dup = opening ? 4'd0 : any_dup;
  wire [3:0] flip = opening ? 4'd0 : any_flip;

  // LINK ENDS
  // Die 0 uses its link 0 and die 1 its link 2, which face each other. Die 0 sends and die 1
  // delivers, while die 1 sends only idle flits, acks and naks.
  wire tx_r1_valid[0:1];
  wire [FH_W-1:0] tx_r1_hdr[0:1];
  wire [BL2_BEAT_W-1:0] tx_r1_data[0:1];
  wire [FB_R1_ECC_W-1:0] tx_r1_ecc[0:1];
  wire tx_r2_valid[0:1];
  wire [FH_W-1:0] tx_r2_hdr[0:1];
  wire [R2_PAY_W-1:0] tx_r2_data[0:1];
  reg rx_r1_valid[0:1];
  reg [R1_FLIT_W-1:0] rx_r1_flit[0:1];
  reg rx_r2_valid[0:1];
  reg [R2_FLIT_W-1:0] rx_r2_flit[0:1];
  wire up[0:1];
  wire ready_r1[0:1];
  wire ready_r2[0:1];
  wire dlv_r1_valid[0:1];
  wire [2:0] dlv_r1_type[0:1];
  wire dlv_r1_beat[0:1];
  wire [BL2_BEAT_W-1:0] dlv_r1_data[0:1];
  wire dlv_r2_valid[0:1];
  wire [2:0] dlv_r2_type[0:1];
  wire [R2_PAY_W-1:0] dlv_r2_data[0:1];

  wire fab_r1_valid;
  wire [2:0] fab_r1_type;
  wire [BL2_BEAT_W-1:0] fab_r1_data;
  wire lnk_r1_ready;
  wire fab_r2_valid;
  wire [2:0] fab_r2_type;
  wire [R2_PAY_W-1:0] fab_r2_data;
  wire lnk_r2_ready;
  wire lnk_r1_dlv_valid;
  wire [2:0] lnk_r1_dlv_type;
  wire lnk_r1_dlv_beat;
  wire [BL2_BEAT_W-1:0] lnk_r1_dlv_data;
  wire fab_r1_dlv_ready;
  wire lnk_r2_dlv_valid;
  wire [2:0] lnk_r2_dlv_type;
  wire [R2_PAY_W-1:0] lnk_r2_dlv_data;
  wire fab_r2_dlv_ready;

  genvar die;
  generate
    for (die = 0; die < 2; die = die + 1) begin : g_die
      bl2_link #(
          .SLICES(1),
          .LINK_ID(die * 2)
      ) u_link (
          .clk(clk),
          .rst_n(rst_n),
          .die_id(die[1:0]),
          .init_done(1'b1),
          .ras_link_en(1'b1),
          .ras_link_rst(1'b0),
          .ras_to_link(TO_LINK[15:0]),
          .ras_replay_limit(REPLAY[7:0]),
          .ras_stall_limit(16'd0),  // stall check off, the harness takes every delivery
          .lnk_up(up[die]),
          .lnk_tx_r1_valid(tx_r1_valid[die]),
          .lnk_tx_r1_hdr(tx_r1_hdr[die]),
          .lnk_tx_r1_data(tx_r1_data[die]),
          .lnk_tx_r1_ecc(tx_r1_ecc[die]),
          .lnk_tx_r2_valid(tx_r2_valid[die]),
          .lnk_tx_r2_hdr(tx_r2_hdr[die]),
          .lnk_tx_r2_data(tx_r2_data[die]),
          .lnk_rx_r1_valid(rx_r1_valid[die]),
          .lnk_rx_r1_hdr(rx_r1_flit[die][FH_W-1:0]),
          .lnk_rx_r1_data(rx_r1_flit[die][FH_W+:BL2_BEAT_W]),
          .lnk_rx_r1_ecc(rx_r1_flit[die][FH_W+BL2_BEAT_W+:FB_R1_ECC_W]),
          .lnk_rx_r2_valid(rx_r2_valid[die]),
          .lnk_rx_r2_hdr(rx_r2_flit[die][FH_W-1:0]),
          .lnk_rx_r2_data(rx_r2_flit[die][FH_W+:R2_PAY_W]),
          .fab_r1_valid((die == 0) ? fab_r1_valid : 1'b0),
          .fab_r1_type((die == 0) ? fab_r1_type : 3'd0),
          .fab_r1_data((die == 0) ? fab_r1_data : {BL2_BEAT_W{1'b0}}),
          .lnk_r1_ready(ready_r1[die]),
          .fab_r2_valid((die == 0) ? fab_r2_valid : 1'b0),
          .fab_r2_type((die == 0) ? fab_r2_type : 3'd0),
          .fab_r2_data((die == 0) ? fab_r2_data : {R2_PAY_W{1'b0}}),
          .lnk_r2_ready(ready_r2[die]),
          .lnk_r1_dlv_valid(dlv_r1_valid[die]),
          .lnk_r1_dlv_type(dlv_r1_type[die]),
          .lnk_r1_dlv_beat(dlv_r1_beat[die]),
          .lnk_r1_dlv_data(dlv_r1_data[die]),
          .fab_r1_dlv_ready((die == 1) ? fab_r1_dlv_ready : 1'b1),
          .lnk_r2_dlv_valid(dlv_r2_valid[die]),
          .lnk_r2_dlv_type(dlv_r2_type[die]),
          .lnk_r2_dlv_data(dlv_r2_data[die]),
          .fab_r2_dlv_ready((die == 1) ? fab_r2_dlv_ready : 1'b1),
          .lnk_tag_drop(),
          .lnk_evt_valid(),
          .lnk_evt_unit(),
          .lnk_evt_code(),
          .lnk_evt_addr(),
          .lnk_evt_syndrome(),
          .lnk_evt_fatal(),
          .fab_reinit(1'b0),
          .fab_loss(1'b0)
      );
    end
  endgenerate

  assign lnk_r1_ready = ready_r1[0];
  assign lnk_r2_ready = ready_r2[0];
  assign lnk_r1_dlv_valid = dlv_r1_valid[1];
  assign lnk_r1_dlv_type = dlv_r1_type[1];
  assign lnk_r1_dlv_beat = dlv_r1_beat[1];
  assign lnk_r1_dlv_data = dlv_r1_data[1];
  assign lnk_r2_dlv_valid = dlv_r2_valid[1];
  assign lnk_r2_dlv_type = dlv_r2_type[1];
  assign lnk_r2_dlv_data = dlv_r2_data[1];

  // CHANNELS
  // Each channel carries a flit in the next cycle. It may drop a flit, flip one of its bits, or
  // send the last flit it carried again in a cycle in which its sender sends nothing. Every such
  // fault counts, and FAULTS bounds the total.
  reg [R1_FLIT_W-1:0] last_r1_q[0:1];
  reg [R2_FLIT_W-1:0] last_r2_q[0:1];
  reg [1:0] have_r1_q;
  reg [1:0] have_r2_q;
  reg [3:0] fault_count_q;
  reg [3:0] fault_now;

  // A flip hits one of sixteen bits: one of each header field, and payload and check bits at
  // both ends of the flit. Every other bit of a field goes through the same CRC and ECC logic.
  function [8:0] flip_position;
    input [3:0] index;
    input region1;
    begin
      case (index)
        4'd0: flip_position = FH_TYPE_LSB;
        4'd1: flip_position = FH_MSEQ_LSB;
        4'd2: flip_position = FH_MSEQ_LSB + FB_MSEQ_W - 1;
        4'd3: flip_position = FH_LAST;
        4'd4: flip_position = FH_ACKV;
        4'd5: flip_position = FH_ACK_LSB;
        4'd6: flip_position = FH_NAKV;
        4'd7: flip_position = FH_NAK_LSB;
        4'd8: flip_position = FH_HELD;
        4'd9: flip_position = FH_CRC_LSB;
        4'd10: flip_position = FH_CRC_LSB + FB_CRC_W - 1;
        4'd11: flip_position = FH_W;
        4'd12: flip_position = FH_W + 2;
        4'd13: flip_position = region1 ? FH_W + BL2_BEAT_W - 1 : FH_W + R2_PAY_W - 1;
        4'd14: flip_position = region1 ? FH_W + BL2_BEAT_W : FH_W + 8;
        default: flip_position = region1 ? R1_FLIT_W - 1 : FH_W + 40;
      endcase
    end
  endfunction

  wire [R1_FLIT_W-1:0] tx_r1_flit[0:1];
  wire [R2_FLIT_W-1:0] tx_r2_flit[0:1];

  generate
    for (die = 0; die < 2; die = die + 1) begin : g_channel
      localparam integer R1 = die * 2;
      localparam integer R2 = die * 2 + 1;

      assign tx_r1_flit[die] = {tx_r1_ecc[die], tx_r1_data[die], tx_r1_hdr[die]};
      assign tx_r2_flit[die] = {tx_r2_data[die], tx_r2_hdr[die]};

      wire [8:0] r1_bit = flip_position(any_flip_bit[R1*4+:4], 1'b1);
      wire [8:0] r2_bit = flip_position(any_flip_bit[R2*4+:4], 1'b0);
      wire [R1_FLIT_W-1:0] r1_mask = flip[R1] ? ({{(R1_FLIT_W - 1) {1'b0}}, 1'b1} << r1_bit) : {R1_FLIT_W{1'b0}};
      wire [R2_FLIT_W-1:0] r2_mask = flip[R2] ? ({{(R2_FLIT_W - 1) {1'b0}}, 1'b1} << r2_bit) : {R2_FLIT_W{1'b0}};

      always @* begin
        fault_now[R1] = tx_r1_valid[die] ? (drop[R1] || flip[R1]) : (dup[R1] && have_r1_q[die]);
        fault_now[R2] = tx_r2_valid[die] ? (drop[R2] || flip[R2]) : (dup[R2] && have_r2_q[die]);
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          rx_r1_valid[1-die] <= 1'b0;
          rx_r2_valid[1-die] <= 1'b0;
          have_r1_q[die] <= 1'b0;
          have_r2_q[die] <= 1'b0;
        end else begin
          if (tx_r1_valid[die]) begin
            rx_r1_valid[1-die] <= !drop[R1];
            rx_r1_flit[1-die] <= tx_r1_flit[die] ^ r1_mask;
            last_r1_q[die] <= tx_r1_flit[die];
            have_r1_q[die] <= 1'b1;
          end else begin
            rx_r1_valid[1-die] <= dup[R1] && have_r1_q[die];
            rx_r1_flit[1-die] <= last_r1_q[die];
          end

          if (tx_r2_valid[die]) begin
            rx_r2_valid[1-die] <= !drop[R2];
            rx_r2_flit[1-die] <= tx_r2_flit[die] ^ r2_mask;
            last_r2_q[die] <= tx_r2_flit[die];
            have_r2_q[die] <= 1'b1;
          end else begin
            rx_r2_valid[1-die] <= dup[R2] && have_r2_q[die];
            rx_r2_flit[1-die] <= last_r2_q[die];
          end
        end
      end
    end
  endgenerate

  wire [3:0] fault_sum = fault_count_q + fault_now[0] + fault_now[1] + fault_now[2] + fault_now[3];

  always @(posedge clk) begin
    if (!rst_n) fault_count_q <= 4'd0;
    else fault_count_q <= fault_sum;
  end

  always @(posedge clk) begin
    if (rst_n) assume (fault_sum <= FAULTS);
  end

  // SENDER
  // Payloads carry a running count, so that no two messages of a region look alike. A data
  // message sends its second beat in the cycle after its first, as the fabric multiplexer does.
  reg [7:0] r1_count_q;
  reg [7:0] r2_count_q;
  reg r1_second_q;
  reg [7:0] r1_done_q;  // messages delivered
  reg [7:0] r2_done_q;

  // The sender holds back while the checker queue is nearly full. A data message takes two
  // places in the region-1 queue, one per beat.
  wire r1_room = ((r1_count_q - r1_done_q) < (DEPTH / 2 - 1));
  wire r2_room = ((r2_count_q - r2_done_q) < (DEPTH - 1));

  wire [2:0] r1_type = (r1_second_q || any_r1_data) ? R1_DATA : R1_BCAST;
  wire [2:0] r2_type = any_r2_tag ? R2_DTAG : R2_PRESP;

  assign fab_r1_valid = r1_second_q || (rst_n && !opening && r1_room && any_r1_valid);
  assign fab_r1_type = r1_type;
  assign fab_r1_data = {{(BL2_BEAT_W - 12) {1'b0}}, r1_type, r1_second_q, r1_count_q};
  assign fab_r2_valid = rst_n && !opening && r2_room && any_r2_valid;
  assign fab_r2_type = r2_type;
  assign fab_r2_data = {{(R2_PAY_W - 11) {1'b0}}, r2_type, r2_count_q};

  wire r1_take = fab_r1_valid && lnk_r1_ready;
  wire r2_take = fab_r2_valid && lnk_r2_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_count_q <= 8'd0;
      r2_count_q <= 8'd0;
      r1_second_q <= 1'b0;
      r1_done_q <= 8'd0;
      r2_done_q <= 8'd0;
    end else begin
      if (r1_take) r1_second_q <= (r1_type == R1_DATA) && !r1_second_q;
      if (r1_take && ((r1_type != R1_DATA) || r1_second_q)) r1_count_q <= r1_count_q + 1'b1;
      if (r2_take) r2_count_q <= r2_count_q + 1'b1;
      if (lnk_r1_dlv_valid && fab_r1_dlv_ready && ((lnk_r1_dlv_type != R1_DATA) || lnk_r1_dlv_beat))
        r1_done_q <= r1_done_q + 1'b1;
      if (lnk_r2_dlv_valid && fab_r2_dlv_ready) r2_done_q <= r2_done_q + 1'b1;
    end
  end

  // RECEIVER
  reg [1:0] r1_stall_q;
  reg [1:0] r2_stall_q;

  assign fab_r1_dlv_ready = opening || any_r1_ready || (r1_stall_q == STALL[1:0]);
  assign fab_r2_dlv_ready = opening || any_r2_ready || (r2_stall_q == STALL[1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_stall_q <= 2'd0;
      r2_stall_q <= 2'd0;
    end else begin
      r1_stall_q <= (lnk_r1_dlv_valid && !fab_r1_dlv_ready) ? r1_stall_q + 1'b1 : 2'd0;
      r2_stall_q <= (lnk_r2_dlv_valid && !fab_r2_dlv_ready) ? r2_stall_q + 1'b1 : 2'd0;
    end
  end

  // PROPERTIES
  bl2_link_order_chk #(
      .SLICES(1),
      .DEPTH (DEPTH),
      .BOUND (BOUND)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .tx_up(up[0]),
      .rx_up(up[1]),
      .fab_r1_valid(fab_r1_valid),
      .fab_r1_type(fab_r1_type),
      .fab_r1_data(fab_r1_data),
      .lnk_r1_ready(lnk_r1_ready),
      .fab_r2_valid(fab_r2_valid),
      .fab_r2_type(fab_r2_type),
      .fab_r2_data(fab_r2_data),
      .lnk_r2_ready(lnk_r2_ready),
      .lnk_r1_dlv_valid(lnk_r1_dlv_valid),
      .lnk_r1_dlv_type(lnk_r1_dlv_type),
      .lnk_r1_dlv_beat(lnk_r1_dlv_beat),
      .lnk_r1_dlv_data(lnk_r1_dlv_data),
      .fab_r1_dlv_ready(fab_r1_dlv_ready),
      .lnk_r2_dlv_valid(lnk_r2_dlv_valid),
      .lnk_r2_dlv_type(lnk_r2_dlv_type),
      .lnk_r2_dlv_data(lnk_r2_dlv_data),
      .fab_r2_dlv_ready(fab_r2_dlv_ready)
  );

  // Once up, the link stays up, because the faults allowed never reach the replay limit.
  reg was_up_q;

  always @(posedge clk) begin
    if (!rst_n) was_up_q <= 1'b0;
    else if (up[0] && up[1]) was_up_q <= 1'b1;
  end

  a_stays_up :
  assert property (@(posedge clk) disable iff (!rst_n) !was_up_q || (up[0] && up[1]));

  // REACH
  c_up :
  cover property (@(posedge clk) rst_n && up[0] && up[1]);

  c_r1_delivered :
  cover property (@(posedge clk) rst_n && lnk_r1_dlv_valid && fab_r1_dlv_ready);

  c_r2_after_fault :
  cover property (@(posedge clk) rst_n && (fault_count_q != 4'd0) && lnk_r2_dlv_valid && fab_r2_dlv_ready);

endmodule
