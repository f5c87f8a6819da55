// Port declarations of the ASAP7 fakeram and fakeregfile macros used by the RAM wrappers

module fakeram7_2048x39 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [10:0] addr_in;
  input wire [38:0] wd_in;
  output wire [38:0] rd_out;
endmodule

module fakeram7_256x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [7:0] addr_in;
  input wire [255:0] wd_in;
  output wire [255:0] rd_out;
endmodule

module fakeram7_64x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [5:0] addr_in;
  input wire [255:0] wd_in;
  output wire [255:0] rd_out;
endmodule

module fakeram7_256x32 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [7:0] addr_in;
  input wire [31:0] wd_in;
  output wire [31:0] rd_out;
endmodule

module fakeram7_256x34 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [7:0] addr_in;
  input wire [33:0] wd_in;
  output wire [33:0] rd_out;
endmodule

module fakeram7_128x64 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [6:0] addr_in;
  input wire [63:0] wd_in;
  output wire [63:0] rd_out;
endmodule

module fakeram7_64x28 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [5:0] addr_in;
  input wire [27:0] wd_in;
  output wire [27:0] rd_out;
endmodule

module fakeram7_64x25 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [5:0] addr_in;
  input wire [24:0] wd_in;
  output wire [24:0] rd_out;
endmodule

module fakeram7_64x21 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [5:0] addr_in;
  input wire [20:0] wd_in;
  output wire [20:0] rd_out;
endmodule

module fakeregfile_128x64 (
    rclk,
    wclk,
    ren_in,
    raddr_in,
    rdata_out,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);
  input wire rclk;
  input wire wclk;
  input wire ren_in;
  input wire [6:0] raddr_in;
  output wire [63:0] rdata_out;
  input wire wen_in;
  input wire [6:0] waddr_in;
  input wire [63:0] wdata_in;
  input wire [63:0] wmask_in;
endmodule

module fakeregfile_64x64 (
    rclk,
    wclk,
    ren_in,
    raddr_in,
    rdata_out,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);
  input wire rclk;
  input wire wclk;
  input wire ren_in;
  input wire [5:0] raddr_in;
  output wire [63:0] rdata_out;
  input wire wen_in;
  input wire [5:0] waddr_in;
  input wire [63:0] wdata_in;
  input wire [63:0] wmask_in;
endmodule

module fakeregfile_32x46 (
    rclk,
    wclk,
    ren_in,
    raddr_in,
    rdata_out,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);
  input wire rclk;
  input wire wclk;
  input wire ren_in;
  input wire [4:0] raddr_in;
  output wire [45:0] rdata_out;
  input wire wen_in;
  input wire [4:0] waddr_in;
  input wire [45:0] wdata_in;
  input wire [45:0] wmask_in;
endmodule
