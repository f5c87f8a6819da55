module bl2_port_checker #(
    parameter int CORES = 16,
    parameter int SLICES = 4,
    parameter int AXIS_PORTS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [CORES-1:0] core_req_valid,
    input logic [CORES-1:0] core_req_ready,
    input logic [CORES*4-1:0] core_req_cmd,
    input logic [CORES*6-1:0] core_req_tag,
    input logic [CORES*48-1:0] core_req_addr,
    input logic [CORES*32-1:0] core_req_mask,
    input logic [CORES*256-1:0] core_req_data,
    input logic [CORES-1:0] core_rsp_valid,
    input logic [CORES-1:0] core_rsp_ready,
    input logic [CORES*6-1:0] core_rsp_tag,
    input logic [CORES*3-1:0] core_rsp_status,
    input logic [CORES-1:0] core_rsp_beat,
    input logic [CORES*256-1:0] core_rsp_data,
    input logic [CORES-1:0] core_xi_valid,
    input logic [CORES-1:0] core_xi_ready,
    input logic [CORES*6-1:0] core_xi_id,
    input logic [CORES-1:0] core_xi_kind,
    input logic [CORES*42-1:0] core_xi_line,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [7:0] m_axi_awid,
    input logic [47:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [255:0] m_axi_wdata,
    input logic [31:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [7:0] m_axi_arid,
    input logic [47:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic m_axi_rready,
    input logic m_axi_bready,
    input logic [AXIS_PORTS-1:0] s_axi_awready,
    input logic [AXIS_PORTS-1:0] s_axi_wready,
    input logic [AXIS_PORTS-1:0] s_axi_arready,
    input logic [AXIS_PORTS-1:0] s_axi_rvalid,
    input logic [AXIS_PORTS-1:0] s_axi_rready,
    input logic [AXIS_PORTS*8-1:0] s_axi_rid,
    input logic [AXIS_PORTS*256-1:0] s_axi_rdata,
    input logic [AXIS_PORTS*2-1:0] s_axi_rresp,
    input logic [AXIS_PORTS-1:0] s_axi_rlast,
    input logic [AXIS_PORTS-1:0] s_axi_bvalid,
    input logic [AXIS_PORTS-1:0] s_axi_bready,
    input logic [AXIS_PORTS*8-1:0] s_axi_bid,
    input logic [AXIS_PORTS*2-1:0] s_axi_bresp
);

  import bl2_tb_pkg::*;

  // Reset is checked from the second cycle it is seen at a clock edge. From a random start
  // state, flops on the synchronised internal reset see no falling edge when that net
  // starts low, and take their reset value only at the first edge.
  logic in_reset = 1'b0;

  always @(posedge clk) in_reset <= !rst_n;

  // CORE PORTS
  for (genvar c = 0; c < CORES; c++) begin : g_core
    wire [2:0] status = core_rsp_status[c*3 +: 3];
    wire one_beat = status == 3'd2 || status == 3'd3 || status == 3'd5;

    a_req_stable: assert property (@(posedge clk) disable iff (!rst_n)
        core_req_valid[c] && !core_req_ready[c] |=> core_req_valid[c] &&
        $stable(core_req_cmd[c*4 +: 4]) && $stable(core_req_tag[c*6 +: 6]) &&
        $stable(core_req_addr[c*48 +: 48]) && $stable(core_req_mask[c*32 +: 32]) &&
        $stable(core_req_data[c*256 +: 256]))
    else tb_fail("sva", $sformatf("core %0d request changed before it was taken", c));

    a_rsp_stable: assert property (@(posedge clk) disable iff (!rst_n)
        core_rsp_valid[c] && !core_rsp_ready[c] |=> core_rsp_valid[c] &&
        $stable(core_rsp_tag[c*6 +: 6]) && $stable(core_rsp_status[c*3 +: 3]) && $stable(core_rsp_beat[c]) &&
        $stable(core_rsp_data[c*256 +: 256]))
    else tb_fail("sva", $sformatf("core %0d response changed before it was taken", c));

    a_rsp_one_beat: assert property (@(posedge clk) disable iff (!rst_n)
        core_rsp_valid[c] && one_beat |-> !core_rsp_beat[c] && core_rsp_data[c*256 +: 256] == '0)
    else tb_fail("sva", $sformatf("core %0d one-beat response with beat 1 or nonzero data", c));

    a_rsp_status: assert property (@(posedge clk) disable iff (!rst_n)
        core_rsp_valid[c] |-> status <= 3'd5)
    else tb_fail("sva", $sformatf("core %0d response with undefined status %0d", c, status));

    a_xi_stable: assert property (@(posedge clk) disable iff (!rst_n)
        core_xi_valid[c] && !core_xi_ready[c] |=> core_xi_valid[c] &&
        $stable(core_xi_id[c*6 +: 6]) && $stable(core_xi_kind[c]) && $stable(core_xi_line[c*42 +: 42]))
    else tb_fail("sva", $sformatf("core %0d XI changed before it was taken", c));

    a_reset_quiet: assert property (@(posedge clk)
        !rst_n && in_reset |-> !core_req_ready[c] && !core_rsp_valid[c] && !core_xi_valid[c])
    else tb_fail("sva", $sformatf("core %0d port active during reset", c));

    // STORE AFTER AN ACCEPTED XI
    // Once a core has accepted an invalidate or demote for a line it sends no new store to it
    // until it is granted the line exclusive again. A store presented before the XI was taken
    // is already sent. A store that the BFM sends as an illegal command on purpose is allowed.
    longint now;
    longint barred_at[line_t];
    line_t tag_line[64];
    longint presented_at;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        now = 0;
        barred_at.delete();
        presented_at = 0;
      end else begin
        automatic line_t req_line = core_req_addr[c*48+6 +: 42];
        now++;
        if (core_req_valid[c] && core_req_ready[c]) begin
          if (core_req_cmd[c*4 +: 4] == CMD_STORE && barred_at.exists(req_line) &&
              barred_at[req_line] < presented_at && !bl2_tb_pkg::core_req_on_purpose[c])
            tb_fail("sva", $sformatf("core %0d sent a store to line 0x%0h after accepting an XI for it at cycle %0d",
                                     c, req_line, barred_at[req_line]));
          tag_line[core_req_tag[c*6 +: 6]] = req_line;
        end
        if (!core_req_valid[c] || core_req_ready[c]) presented_at = now + 1;
        if (core_rsp_valid[c] && core_rsp_ready[c] && !core_rsp_beat[c] && status == ST_GRANT_EX)
          barred_at.delete(tag_line[core_rsp_tag[c*6 +: 6]]);
        if (core_xi_valid[c] && core_xi_ready[c]) barred_at[core_xi_line[c*42 +: 42]] = now;
      end
    end
  end

  // AXI MASTER
  a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awid) &&
      $stable(m_axi_awaddr) && $stable(m_axi_awlen) && $stable(m_axi_awsize) && $stable(m_axi_awburst))
  else tb_fail("sva", "AXI master write address changed before it was taken");

  a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
      $stable(m_axi_wstrb) && $stable(m_axi_wlast))
  else tb_fail("sva", "AXI master write data changed before it was taken");

  a_w_full: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wstrb == '1)
  else tb_fail("sva", "AXI master write without every strobe set");

  a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid) &&
      $stable(m_axi_araddr) && $stable(m_axi_arlen) && $stable(m_axi_arsize) && $stable(m_axi_arburst))
  else tb_fail("sva", "AXI master read address changed before it was taken");

  a_master_reset: assert property (@(posedge clk)
      !rst_n && in_reset |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_rready && !m_axi_bready)
  else tb_fail("sva", "AXI master active during reset");

  // AXI SLAVES
  for (genvar p = 0; p < AXIS_PORTS; p++) begin : g_slave
    a_r_stable: assert property (@(posedge clk) disable iff (!rst_n)
        s_axi_rvalid[p] && !s_axi_rready[p] |=> s_axi_rvalid[p] && $stable(s_axi_rid[p*8 +: 8]) &&
        $stable(s_axi_rdata[p*256 +: 256]) && $stable(s_axi_rresp[p*2 +: 2]) && $stable(s_axi_rlast[p]))
    else tb_fail("sva", $sformatf("DMA port %0d read data changed before it was taken", p));

    a_b_stable: assert property (@(posedge clk) disable iff (!rst_n)
        s_axi_bvalid[p] && !s_axi_bready[p] |=> s_axi_bvalid[p] && $stable(s_axi_bid[p*8 +: 8]) &&
        $stable(s_axi_bresp[p*2 +: 2]))
    else tb_fail("sva", $sformatf("DMA port %0d write response changed before it was taken", p));

    a_slave_reset: assert property (@(posedge clk)
        !rst_n && in_reset |-> !s_axi_awready[p] && !s_axi_wready[p] && !s_axi_arready[p] &&
                   !s_axi_rvalid[p] && !s_axi_bvalid[p])
    else tb_fail("sva", $sformatf("DMA port %0d active during reset", p));
  end

endmodule
