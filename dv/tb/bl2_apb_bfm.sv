module bl2_apb_bfm #(
    parameter int ADDR_W = 12,
    parameter int TIMEOUT = 64
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              psel,
    output logic              penable,
    output logic              pwrite,
    output logic [ADDR_W-1:0] paddr,
    output logic [31:0]       pwdata,
    output logic [3:0]        pstrb,
    output logic [2:0]        pprot,
    input  logic [31:0]       prdata,
    input  logic              pready,
    input  logic              pslverr
);

  import bl2_tb_pkg::*;

  int unsigned n_access;
  bit          no_wait_states = 1;   // the register port answers every access at once
  logic [3:0]  write_strobe = 4'hf;   // PSTRB of writes

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  task automatic access(bit write, logic [ADDR_W-1:0] addr, logic [31:0] wdata,
                        output logic [31:0] rdata, output logic slverr);
    int wait_cycles = 0;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? wdata : 32'b0;
    pstrb <= write ? write_strobe : 4'h0;
    pprot <= 3'b000;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) begin
      wait_cycles++;
      if (wait_cycles > TIMEOUT) begin
        tb_fail("apb", $sformatf("no PREADY within %0d cycles at 0x%0h", TIMEOUT, addr));
        break;
      end
      @(posedge clk);
    end
    if (no_wait_states && wait_cycles > 0)
      tb_fail("apb", $sformatf("access to 0x%0h took %0d wait states", addr, wait_cycles));
    rdata = prdata;
    slverr = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    n_access++;
  endtask

  task automatic write(logic [ADDR_W-1:0] addr, logic [31:0] data);
    logic [31:0] unused;
    logic slverr;
    access(1'b1, addr, data, unused, slverr);
    if (slverr) tb_fail("apb", $sformatf("write of 0x%0h to 0x%0h answered PSLVERR", data, addr));
  endtask

  task automatic read(logic [ADDR_W-1:0] addr, output logic [31:0] data);
    logic slverr;
    access(1'b0, addr, 32'b0, data, slverr);
    if (slverr) tb_fail("apb", $sformatf("read of 0x%0h answered PSLVERR", addr));
  endtask

  task automatic expect_value(logic [ADDR_W-1:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask))
      tb_fail("apb", $sformatf("register 0x%0h reads 0x%08h, expected 0x%08h under mask 0x%08h",
                               addr, data, expected, mask));
  endtask

endmodule
