// Flop-based FIFO whose read data is the head entry
module bl2_fifo #(
    parameter integer DEPTH = 4,
    parameter integer WIDTH = 8,
    parameter integer HEAD_REG = 0,  // read data from a register of its own
    parameter integer PUSH_ON_POP = 1,  // a push into a full FIFO is taken beside a pop
    parameter integer TAIL_WRITE = 0  // the free tail entry takes wdata in every cycle, only without PUSH_ON_POP
) (
    clk,
    rst_n,
    push,
    wdata,
    pop,
    rdata,
    full,
    empty,
    count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam [31:0] LAST_INDEX = DEPTH - 1;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [PTR_W-1:0] PTR_LAST = LAST_INDEX[PTR_W-1:0];
  localparam [CNT_W-1:0] CNT_FULL = DEPTH_WORD[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] wdata;
  input wire pop;
  output wire [WIDTH-1:0] rdata;
  output wire full;
  output wire empty;
  output wire [CNT_W-1:0] count;

  // STORAGE
  // The entries stay in flops so that the head is readable in the cycle it arrives.
  reg [WIDTH-1:0] entry[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [CNT_W-1:0] count_q;

  wire do_pop = pop & (count_q != {CNT_W{1'b0}});
  wire room = (count_q != CNT_FULL);
  wire do_push = push & (room | ((PUSH_ON_POP != 0) & do_pop));

  // Without PUSH_ON_POP the write enable does not wait for a late pop, and with TAIL_WRITE it
  // does not wait for the push either. The tail entry is free whenever the FIFO has room, so
  // writing it without a push changes nothing that can be read.
  wire tail_we = (TAIL_WRITE != 0) ? room : do_push;

  always @(posedge clk) begin
    if (tail_we) entry[wr_ptr] <= wdata;
  end

  // POINTERS AND COUNT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      count_q <= {CNT_W{1'b0}};
    end else begin
      if (do_push) wr_ptr <= (wr_ptr == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
      if (do_pop) rd_ptr <= (rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
      if (do_push & ~do_pop) count_q <= count_q + 1'b1;
      else if (do_pop & ~do_push) count_q <= count_q - 1'b1;
    end
  end

  // HEAD
  // With HEAD_REG the head is copied into a register whenever it changes, taking the entry after
  // it or the pushed word, so that rdata comes from a flop and not through the read multiplexer.
  generate
    if (HEAD_REG != 0) begin : g_head_reg
      wire [PTR_W-1:0] rd_after = (rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
      reg [WIDTH-1:0] head_q;

      // The head is reset although it holds data, because where a build makes its input constant
      // an unreset head would rest on its power-up value.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) head_q <= {WIDTH{1'b0}};
        else if (do_pop) head_q <= (do_push && (wr_ptr == rd_after)) ? wdata : entry[rd_after];
        else if (do_push && (count_q == {CNT_W{1'b0}})) head_q <= wdata;
      end

      assign rdata = head_q;
    end else begin : g_head_mux
      assign rdata = entry[rd_ptr];
    end
  endgenerate
  assign full = (count_q == CNT_FULL);
  assign empty = (count_q == {CNT_W{1'b0}});
  assign count = count_q;

endmodule
