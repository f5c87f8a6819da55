module bl2_known_checker #(
    parameter int CORES = 16,
    parameter int LINKS = 3,
    parameter int AXIS_PORTS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [CORES-1:0] core_req_ready,
    input logic [CORES-1:0] core_rsp_valid,
    input logic [CORES*6-1:0] core_rsp_tag,
    input logic [CORES*3-1:0] core_rsp_status,
    input logic [CORES-1:0] core_rsp_beat,
    input logic [CORES-1:0] core_xi_valid,
    input logic [CORES*6-1:0] core_xi_id,
    input logic [CORES-1:0] core_xi_kind,
    input logic [LINKS-1:0] lnk_tx_r1_valid,
    input logic [LINKS-1:0] lnk_tx_r2_valid,
    input logic m_axi_awvalid,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_wvalid,
    input logic m_axi_wlast,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic [7:0] m_axi_arlen,
    input logic m_axi_rready,
    input logic [AXIS_PORTS-1:0] s_axi_awready,
    input logic [AXIS_PORTS-1:0] s_axi_wready,
    input logic [AXIS_PORTS-1:0] s_axi_bvalid,
    input logic [AXIS_PORTS*2-1:0] s_axi_bresp,
    input logic [AXIS_PORTS-1:0] s_axi_arready,
    input logic [AXIS_PORTS-1:0] s_axi_rvalid,
    input logic [AXIS_PORTS*2-1:0] s_axi_rresp,
    input logic [AXIS_PORTS-1:0] s_axi_rlast,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic irq_error,
    input logic irq_fatal
);

  import bl2_tb_pkg::*;

  // The check starts at the falling edge after the third rising edge of the first reset, by
  // which the asynchronous reset has reached every control flop even from an unknown start
  // state, and holds to the end.
  int reset_edges = 0;
  logic checking = 1'b0;
  int failures = 0;

  always @(posedge clk) begin
    if (!rst_n && reset_edges < 2) reset_edges <= reset_edges + 1;
    if (reset_edges == 2) checking <= 1'b1;
  end

  task automatic expect_known(string name, logic [255:0] value);
    if ($isunknown(value) && failures < 20) begin
      failures++;
      tb_fail("known", $sformatf("%s is unknown at %0t (rst_n %b)", name, $time, rst_n));
    end
  endtask

  // HANDSHAKES AND INTERRUPTS
  always @(negedge clk) begin
    if (checking) begin
      expect_known("core_req_ready", 256'(core_req_ready));
      expect_known("core_rsp_valid", 256'(core_rsp_valid));
      expect_known("core_xi_valid", 256'(core_xi_valid));
      expect_known("lnk_tx_r1_valid", 256'(lnk_tx_r1_valid));
      expect_known("lnk_tx_r2_valid", 256'(lnk_tx_r2_valid));
      expect_known("m_axi valids and readies",
                   256'({m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready}));
      expect_known("s_axi valids and readies",
                   256'({s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid}));
      expect_known("apb_pready", 256'(apb_pready));
      expect_known("irq_error and irq_fatal", 256'({irq_error, irq_fatal}));

      // CONTROL FIELDS OF A TRANSFER
      for (int c = 0; c < CORES; c++) begin
        if (core_rsp_valid[c] === 1'b1)
          expect_known($sformatf("core %0d response tag, status and beat", c),
                       256'({core_rsp_tag[c*6+:6], core_rsp_status[c*3+:3], core_rsp_beat[c]}));
        if (core_xi_valid[c] === 1'b1)
          expect_known($sformatf("core %0d XI id and kind", c), 256'({core_xi_id[c*6+:6], core_xi_kind[c]}));
      end
      if (m_axi_awvalid === 1'b1) expect_known("m_axi_awlen", 256'(m_axi_awlen));
      if (m_axi_arvalid === 1'b1) expect_known("m_axi_arlen", 256'(m_axi_arlen));
      if (m_axi_wvalid === 1'b1) expect_known("m_axi_wlast", 256'(m_axi_wlast));
      for (int p = 0; p < AXIS_PORTS; p++) begin
        if (s_axi_bvalid[p] === 1'b1) expect_known("s_axi_bresp", 256'(s_axi_bresp[p*2+:2]));
        if (s_axi_rvalid[p] === 1'b1) expect_known("s_axi_rresp and rlast", 256'({s_axi_rresp[p*2+:2], s_axi_rlast[p]}));
      end
      if (apb_pready === 1'b1) expect_known("apb_pslverr", 256'(apb_pslverr));
    end
  end

endmodule
