// Link-init handshake of one region
module bl2_link_init (
    clk,
    rst_n,
    go,
    restart,
    clear_done,
    init_seen,
    init_ack_in,
    init1_sent,
    up,
    up_next,
    init_send,
    init_ack_out
);

  input wire clk;
  input wire rst_n;
  input wire go;
  input wire restart;
  input wire clear_done;
  input wire init_seen;
  input wire init_ack_in;
  input wire init1_sent;
  output wire up;
  output wire up_next;  // up in the next cycle
  output wire init_send;
  output wire init_ack_out;

  // STATES
  localparam [1:0] ST_OFF = 2'd0;
  localparam [1:0] ST_SEND0 = 2'd1;  // INIT with bit 2 clear
  localparam [1:0] ST_SEND1 = 2'd2;  // an INIT has been received
  localparam [1:0] ST_UP = 2'd3;

  reg [1:0] state_q;
  reg sent1_q;
  reg acked_q;  // an INIT with the ack bit has arrived in ST_SEND1

  // The region comes up only once its queues have drained, because the drain and the handshake
  // start together and a handshake over short wires can finish first. The other end stops sending
  // INIT flits once it is up, so its ack is kept until the drain is done.
  wire acked = acked_q | (init_seen & init_ack_in);

  reg [1:0] state_next;

  always @* begin
    state_next = state_q;
    if (!go) state_next = ST_OFF;
    else if (restart) state_next = ST_SEND0;
    else begin
      case (state_q)
        ST_OFF: state_next = ST_SEND0;
        ST_SEND0: if (init_seen) state_next = ST_SEND1;
        ST_SEND1: if (acked & sent1_q & clear_done) state_next = ST_UP;
        default: state_next = ST_UP;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_OFF;
      sent1_q <= 1'b0;
      acked_q <= 1'b0;
    end else begin
      state_q <= state_next;
      if (!go || restart || (state_q != ST_SEND1)) begin
        sent1_q <= 1'b0;
        acked_q <= 1'b0;
      end else begin
        if (init1_sent) sent1_q <= 1'b1;
        acked_q <= acked;
      end
    end
  end

  assign up = (state_q == ST_UP);
  assign up_next = (state_next == ST_UP);
  assign init_send = (state_q == ST_SEND0) | (state_q == ST_SEND1);
  assign init_ack_out = (state_q == ST_SEND1);

endmodule
