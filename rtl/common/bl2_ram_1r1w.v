// One-read one-write RAM wrapper, flops up to 4096 bits and ASAP7 fakeregfile macros above
module bl2_ram_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64
) (
    clk,
    re,
    raddr,
    rdata,
    we,
    waddr,
    wdata
);

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire clk;
  input wire re;
  input wire [ADDR_W-1:0] raddr;
  output wire [WIDTH-1:0] rdata;
  input wire we;
  input wire [ADDR_W-1:0] waddr;
  input wire [WIDTH-1:0] wdata;

  // MACRO CHOICE
  // Same cost rule as the single-port wrapper: area with halo plus 500 um2 per macro.
  localparam integer MACRO_TYPES = 3;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 128;
        1: macro_depth = 64;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 64;
        1: macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        0: macro_area = 465;
        1: macro_area = 396;
        default: macro_area = 210;
      endcase
    end
  endfunction

  function integer best_macro;
    input integer depth;
    input integer width;
    integer kind;
    integer cost;
    integer best_cost;
    begin
      best_macro = 0;
      best_cost = 0;
      for (kind = 0; kind < MACRO_TYPES; kind = kind + 1) begin
        cost = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
               ((width + macro_width(kind) - 1) / macro_width(kind)) * (macro_area(kind) + 500);
        if (kind == 0 || cost < best_cost) begin
          best_macro = kind;
          best_cost = cost;
        end
      end
    end
  endfunction

`ifdef SYNTHESIS
  localparam integer USE_MACRO = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  genvar row;
  genvar col;
  generate
    if (USE_MACRO != 0) begin : g_macro

      // TILING
      localparam integer KIND = best_macro(DEPTH, WIDTH);
      localparam integer M_DEPTH = macro_depth(KIND);
      localparam integer M_WIDTH = macro_width(KIND);
      localparam integer M_ADDR_W = $clog2(M_DEPTH);
      localparam integer ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
      localparam integer COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer PAD_W = COLS * M_WIDTH;
      localparam integer RD_ROWS = (ROWS > 1) ? (1 << ROW_W) : 1;

      wire [M_ADDR_W-1:0] macro_raddr;
      wire [M_ADDR_W-1:0] macro_waddr;
      wire [ROW_W-1:0] rrow_sel;
      wire [ROW_W-1:0] wrow_sel;
      wire [PAD_W-1:0] wdata_pad;
      wire [PAD_W-1:0] wmask = {PAD_W{1'b1}};
      wire [RD_ROWS*PAD_W-1:0] rd_all;

      if (ROWS > 1) begin : g_rows
        assign macro_raddr = raddr[M_ADDR_W-1:0];
        assign macro_waddr = waddr[M_ADDR_W-1:0];
        assign rrow_sel = raddr[ADDR_W-1:M_ADDR_W];
        assign wrow_sel = waddr[ADDR_W-1:M_ADDR_W];
      end else begin : g_one_row
        assign macro_raddr[ADDR_W-1:0] = raddr;
        assign macro_waddr[ADDR_W-1:0] = waddr;
        if (M_ADDR_W > ADDR_W) begin : g_addr_pad
          assign macro_raddr[M_ADDR_W-1:ADDR_W] = {(M_ADDR_W - ADDR_W) {1'b0}};
          assign macro_waddr[M_ADDR_W-1:ADDR_W] = {(M_ADDR_W - ADDR_W) {1'b0}};
        end
        assign rrow_sel = {ROW_W{1'b0}};
        assign wrow_sel = {ROW_W{1'b0}};
      end

      assign wdata_pad[WIDTH-1:0] = wdata;
      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      // MACRO ARRAY
      // The macro is taken to return the old word when a read meets a write to the same
      // address, as the simulation model does. Its library has no model that shows this.
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_re = re & (rrow_sel == row);
        wire row_we = we & (wrow_sel == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [M_WIDTH-1:0] wd = wdata_pad[col*M_WIDTH+:M_WIDTH];
          wire [M_WIDTH-1:0] wm = wmask[col*M_WIDTH+:M_WIDTH];
          wire [M_WIDTH-1:0] rd;
          if (KIND == 0) begin : g_128x64
            fakeregfile_128x64 u_ram (
                .rclk(clk),
                .wclk(clk),
                .ren_in(row_re),
                .raddr_in(macro_raddr),
                .rdata_out(rd),
                .wen_in(row_we),
                .waddr_in(macro_waddr),
                .wdata_in(wd),
                .wmask_in(wm)
            );
          end else if (KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_ram (
                .rclk(clk),
                .wclk(clk),
                .ren_in(row_re),
                .raddr_in(macro_raddr),
                .rdata_out(rd),
                .wen_in(row_we),
                .waddr_in(macro_waddr),
                .wdata_in(wd),
                .wmask_in(wm)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_ram (
                .rclk(clk),
                .wclk(clk),
                .ren_in(row_re),
                .raddr_in(macro_raddr),
                .rdata_out(rd),
                .wen_in(row_we),
                .waddr_in(macro_waddr),
                .wdata_in(wd),
                .wmask_in(wm)
            );
          end
          assign rd_all[row*PAD_W+col*M_WIDTH+:M_WIDTH] = rd;
        end
      end

      // READ ROW SELECT
      // Rows past the last macro read as zero so that the select never leaves the bus.
      if (RD_ROWS > ROWS) begin : g_rd_pad
        assign rd_all[RD_ROWS*PAD_W-1:ROWS*PAD_W] = {((RD_ROWS - ROWS) * PAD_W) {1'b0}};
      end

      if (ROWS > 1) begin : g_rd_mux
        reg [ROW_W-1:0] row_q;

        always @(posedge clk) begin
          if (re) row_q <= rrow_sel;
        end

        assign rdata = rd_all[row_q*PAD_W+:WIDTH];
      end else begin : g_rd_direct
        assign rdata = rd_all[WIDTH-1:0];
        if (PAD_W > WIDTH) begin : g_rd_unused
          wire unused_pad = ^rd_all[PAD_W-1:WIDTH];
        end
      end

    end else begin : g_flop

      // STORAGE
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we) mem[waddr] <= wdata;
      end

      // READ PORT
      // The read data is defined only in the cycle after a read, and simulation shows it unknown
      // otherwise. Synthesis loads the register every cycle instead of holding it, so that an
      // instance that is never read has no register whose value only a power-up guess could set.
`ifdef SYNTHESIS
      /* verilator lint_off UNUSEDSIGNAL */
      wire read_enable_unused = re;
      /* verilator lint_on UNUSEDSIGNAL */
`endif

      always @(posedge clk) begin
`ifdef SYNTHESIS
        rdata_q <= mem[raddr];
`else
        if (re) rdata_q <= mem[raddr];
        else rdata_q <= {WIDTH{1'bx}};
`endif
      end

      assign rdata = rdata_q;

    end
  endgenerate

endmodule
