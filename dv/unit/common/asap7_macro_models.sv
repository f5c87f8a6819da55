// Behavioural models of the ASAP7 fakeram and fakeregfile macros for the RAM wrapper bench and the netlist test

// Read data is unknown except in the cycle after a read, and a read that meets a write to the
// same address in a register file returns the old word. An unknown enable spoils the addressed
// word, so that a netlist started from unknown values cannot hide an unknown control.
module sp_macro_model #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32,
    parameter integer ADDR_W = 6
) (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [ADDR_W-1:0] addr_in,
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

module rf_macro_model #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
    parameter integer ADDR_W = 6
) (
    input wire rclk,
    input wire wclk,
    input wire ren_in,
    input wire [ADDR_W-1:0] raddr_in,
    output reg [WIDTH-1:0] rdata_out,
    input wire wen_in,
    input wire [ADDR_W-1:0] waddr_in,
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
    input wire [10:0] addr_in,
    input wire [38:0] wd_in,
    output wire [38:0] rd_out
);
  sp_macro_model #(
      .DEPTH(2048),
      .WIDTH(39),
      .ADDR_W(11)
  ) u_model (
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
    input wire [7:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);
  sp_macro_model #(
      .DEPTH(256),
      .WIDTH(256),
      .ADDR_W(8)
  ) u_model (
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
    input wire [5:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);
  sp_macro_model #(
      .DEPTH(64),
      .WIDTH(256),
      .ADDR_W(6)
  ) u_model (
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
    input wire [7:0] addr_in,
    input wire [31:0] wd_in,
    output wire [31:0] rd_out
);
  sp_macro_model #(
      .DEPTH(256),
      .WIDTH(32),
      .ADDR_W(8)
  ) u_model (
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
    input wire [7:0] addr_in,
    input wire [33:0] wd_in,
    output wire [33:0] rd_out
);
  sp_macro_model #(
      .DEPTH(256),
      .WIDTH(34),
      .ADDR_W(8)
  ) u_model (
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
    input wire [6:0] addr_in,
    input wire [63:0] wd_in,
    output wire [63:0] rd_out
);
  sp_macro_model #(
      .DEPTH(128),
      .WIDTH(64),
      .ADDR_W(7)
  ) u_model (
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
    input wire [5:0] addr_in,
    input wire [27:0] wd_in,
    output wire [27:0] rd_out
);
  sp_macro_model #(
      .DEPTH(64),
      .WIDTH(28),
      .ADDR_W(6)
  ) u_model (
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
    input wire [5:0] addr_in,
    input wire [24:0] wd_in,
    output wire [24:0] rd_out
);
  sp_macro_model #(
      .DEPTH(64),
      .WIDTH(25),
      .ADDR_W(6)
  ) u_model (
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
    input wire [5:0] addr_in,
    input wire [20:0] wd_in,
    output wire [20:0] rd_out
);
  sp_macro_model #(
      .DEPTH(64),
      .WIDTH(21),
      .ADDR_W(6)
  ) u_model (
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
    input wire [6:0] raddr_in,
    output wire [63:0] rdata_out,
    input wire wen_in,
    input wire [6:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);
  rf_macro_model #(
      .DEPTH(128),
      .WIDTH(64),
      .ADDR_W(7)
  ) u_model (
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
    input wire [5:0] raddr_in,
    output wire [63:0] rdata_out,
    input wire wen_in,
    input wire [5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);
  rf_macro_model #(
      .DEPTH(64),
      .WIDTH(64),
      .ADDR_W(6)
  ) u_model (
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
    input wire [4:0] raddr_in,
    output wire [45:0] rdata_out,
    input wire wen_in,
    input wire [4:0] waddr_in,
    input wire [45:0] wdata_in,
    input wire [45:0] wmask_in
);
  rf_macro_model #(
      .DEPTH(32),
      .WIDTH(46),
      .ADDR_W(5)
  ) u_model (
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
