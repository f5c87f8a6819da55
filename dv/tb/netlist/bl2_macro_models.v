// Behavioural models of the ASAP7 memory macros for simulation of the synthesized netlist

// SINGLE-PORT ARRAY
// Read data is unknown except in the cycle after a read, as in the RAM wrapper's own model, so
// that the netlist sees exactly what the RTL saw.
module bl2_macro_sp #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [$clog2(DEPTH)-1:0] addr_in,
    input wire [WIDTH-1:0] wd_in,
    output reg [WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) mem[addr_in] <= wd_in;
    else if (ce_in !== 1'b0 && we_in !== 1'b0) mem[addr_in] <= {WIDTH{1'bx}};
    if (ce_in === 1'b1 && we_in === 1'b0) rd_out <= mem[addr_in];
    else rd_out <= {WIDTH{1'bx}};
  end

endmodule

// ONE-READ ONE-WRITE ARRAY
// A read that meets a write to the same entry returns the old word, as the wrapper assumes.
module bl2_macro_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64
) (
    input wire rclk,
    input wire wclk,
    input wire ren_in,
    input wire [$clog2(DEPTH)-1:0] raddr_in,
    output reg [WIDTH-1:0] rdata_out,
    input wire wen_in,
    input wire [$clog2(DEPTH)-1:0] waddr_in,
    input wire [WIDTH-1:0] wdata_in,
    input wire [WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in === 1'b1) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    else if (wen_in !== 1'b0) mem[waddr_in] <= {WIDTH{1'bx}};
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1) rdata_out <= mem[raddr_in];
    else rdata_out <= {WIDTH{1'bx}};
  end

endmodule

module fakeram7_2048x39 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [$clog2(2048)-1:0] addr_in,
    input wire [39-1:0] wd_in,
    output wire [39-1:0] rd_out
);
  bl2_macro_sp #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_array (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_256x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [$clog2(256)-1:0] addr_in,
    input wire [256-1:0] wd_in,
    output wire [256-1:0] rd_out
);
  bl2_macro_sp #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_array (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_64x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [$clog2(64)-1:0] addr_in,
    input wire [256-1:0] wd_in,
    output wire [256-1:0] rd_out
);
  bl2_macro_sp #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_array (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_256x32 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [$clog2(256)-1:0] addr_in,
    input wire [32-1:0] wd_in,
    output wire [32-1:0] rd_out
);
  bl2_macro_sp #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_array (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_256x34 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [$clog2(256)-1:0] addr_in,
    input wire [34-1:0] wd_in,
    output wire [34-1:0] rd_out
);
  bl2_macro_sp #(
      .DEPTH(256),
      .WIDTH(34)
  ) u_array (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_128x64 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [$clog2(128)-1:0] addr_in,
    input wire [64-1:0] wd_in,
    output wire [64-1:0] rd_out
);
  bl2_macro_sp #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_array (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_64x28 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [$clog2(64)-1:0] addr_in,
    input wire [28-1:0] wd_in,
    output wire [28-1:0] rd_out
);
  bl2_macro_sp #(
      .DEPTH(64),
      .WIDTH(28)
  ) u_array (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_64x25 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [$clog2(64)-1:0] addr_in,
    input wire [25-1:0] wd_in,
    output wire [25-1:0] rd_out
);
  bl2_macro_sp #(
      .DEPTH(64),
      .WIDTH(25)
  ) u_array (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_64x21 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [$clog2(64)-1:0] addr_in,
    input wire [21-1:0] wd_in,
    output wire [21-1:0] rd_out
);
  bl2_macro_sp #(
      .DEPTH(64),
      .WIDTH(21)
  ) u_array (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeregfile_128x64 (
    input wire rclk,
    input wire wclk,
    input wire ren_in,
    input wire [$clog2(128)-1:0] raddr_in,
    output wire [64-1:0] rdata_out,
    input wire wen_in,
    input wire [$clog2(128)-1:0] waddr_in,
    input wire [64-1:0] wdata_in,
    input wire [64-1:0] wmask_in
);
  bl2_macro_1r1w #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_array (
      .rclk(rclk),
      .wclk(wclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );
endmodule

module fakeregfile_64x64 (
    input wire rclk,
    input wire wclk,
    input wire ren_in,
    input wire [$clog2(64)-1:0] raddr_in,
    output wire [64-1:0] rdata_out,
    input wire wen_in,
    input wire [$clog2(64)-1:0] waddr_in,
    input wire [64-1:0] wdata_in,
    input wire [64-1:0] wmask_in
);
  bl2_macro_1r1w #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_array (
      .rclk(rclk),
      .wclk(wclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );
endmodule

module fakeregfile_32x46 (
    input wire rclk,
    input wire wclk,
    input wire ren_in,
    input wire [$clog2(32)-1:0] raddr_in,
    output wire [46-1:0] rdata_out,
    input wire wen_in,
    input wire [$clog2(32)-1:0] waddr_in,
    input wire [46-1:0] wdata_in,
    input wire [46-1:0] wmask_in
);
  bl2_macro_1r1w #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_array (
      .rclk(rclk),
      .wclk(wclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );
endmodule
