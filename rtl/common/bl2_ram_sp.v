// Single-port RAM wrapper, flops up to 4096 bits and ASAP7 fakeram macros above
module bl2_ram_sp #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 32
) (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  // MACRO CHOICE
  // Each candidate costs its area with the 2 um placement halo plus 500 um2 for pin access,
  // which steers wide arrays toward fewer, larger macros.
  localparam integer MACRO_TYPES = 9;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 2048;
        1: macro_depth = 256;
        2: macro_depth = 64;
        3: macro_depth = 256;
        4: macro_depth = 256;
        5: macro_depth = 128;
        6: macro_depth = 64;
        7: macro_depth = 64;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 39;
        1: macro_width = 256;
        2: macro_width = 256;
        3: macro_width = 32;
        4: macro_width = 34;
        5: macro_width = 64;
        6: macro_width = 28;
        7: macro_width = 25;
        default: macro_width = 21;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        0: macro_area = 4151;
        1: macro_area = 3278;
        2: macro_area = 1892;
        3: macro_area = 569;
        4: macro_area = 595;
        5: macro_area = 530;
        6: macro_area = 186;
        7: macro_area = 171;
        default: macro_area = 145;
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

      wire [M_ADDR_W-1:0] macro_addr;
      wire [ROW_W-1:0] row_sel;
      wire [PAD_W-1:0] wdata_pad;
      wire [RD_ROWS*PAD_W-1:0] rd_all;

      if (ROWS > 1) begin : g_rows
        assign macro_addr = addr[M_ADDR_W-1:0];
        assign row_sel = addr[ADDR_W-1:M_ADDR_W];
      end else begin : g_one_row
        assign macro_addr[ADDR_W-1:0] = addr;
        if (M_ADDR_W > ADDR_W) begin : g_addr_pad
          assign macro_addr[M_ADDR_W-1:ADDR_W] = {(M_ADDR_W - ADDR_W) {1'b0}};
        end
        assign row_sel = {ROW_W{1'b0}};
      end

      assign wdata_pad[WIDTH-1:0] = wdata;
      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      // MACRO ARRAY
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_en = en & (row_sel == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [M_WIDTH-1:0] wd = wdata_pad[col*M_WIDTH+:M_WIDTH];
          wire [M_WIDTH-1:0] rd;
          if (KIND == 0) begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end else if (KIND == 1) begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end else if (KIND == 2) begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end else if (KIND == 3) begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end else if (KIND == 4) begin : g_256x34
            fakeram7_256x34 u_ram (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end else if (KIND == 5) begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end else if (KIND == 6) begin : g_64x28
            fakeram7_64x28 u_ram (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end else if (KIND == 7) begin : g_64x25
            fakeram7_64x25 u_ram (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end else begin : g_64x21
            fakeram7_64x21 u_ram (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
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
          if (en & ~we) row_q <= row_sel;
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
        if (en & we) mem[addr] <= wdata;
      end

      // READ PORT
      // In simulation the read data is unknown except in the cycle after a read, as for the
      // macros, so that a read of stale data shows up in the testbench.
      always @(posedge clk) begin
        if (en & ~we) rdata_q <= mem[addr];
`ifndef SYNTHESIS
        else rdata_q <= {WIDTH{1'bx}};
`endif
      end

      assign rdata = rdata_q;

    end
  endgenerate

endmodule
