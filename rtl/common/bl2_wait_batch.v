// Batch of waiting requesters, which bounds how often a round robin passes one over
module bl2_wait_batch #(
    parameter integer N = 4
) (
    clk,
    rst_n,
    clear,
    passed,
    stay,
    allowed
);

  input wire clk;
  input wire rst_n;
  input wire clear;  // drop every wait, as at reset
  input wire [N-1:0] passed;  // offered and not granted
  input wire [N-1:0] stay;  // still waiting if it was
  output wire [N-1:0] allowed;  // may be granted in this cycle

  // A requester that is passed over waits while stay holds. The requesters waiting when the last
  // batch empties form the next batch, and while a batch is open only its members are allowed, so
  // a requester is passed over at most 2 x (N - 1) times. The mask is a flop, so a grant path
  // gains only an AND input.
  reg [N-1:0] wait_q;
  reg [N-1:0] batch_q;
  reg [N-1:0] allowed_q;
  wire [N-1:0] wait_next = (wait_q | passed) & stay;
  wire [N-1:0] batch_left = batch_q & stay;
  wire [N-1:0] batch_next = (batch_left != {N{1'b0}}) ? batch_left : wait_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= {N{1'b0}};
      batch_q <= {N{1'b0}};
      allowed_q <= {N{1'b1}};
    end else if (clear) begin
      wait_q <= {N{1'b0}};
      batch_q <= {N{1'b0}};
      allowed_q <= {N{1'b1}};
    end else begin
      wait_q <= wait_next;
      batch_q <= batch_next;
      allowed_q <= (batch_next != {N{1'b0}}) ? batch_next : {N{1'b1}};
    end
  end

  assign allowed = allowed_q;

endmodule
