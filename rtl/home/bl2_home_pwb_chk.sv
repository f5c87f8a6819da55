// Assertions on the posted write buffer and the AXI write channels, bound to bl2_home_pwb
module bl2_home_pwb_chk #(
    parameter integer SLICES = 4,
    parameter integer PWB = 48
) (
    input wire clk,
    input wire rst_n,
    input wire [SLICES-1:0] home_mwr_valid,
    input wire [SLICES-1:0] home_mwr_ready,
    input wire [SLICES-1:0] home_mwr_beat,
    input wire m_axi_awvalid,
    input wire m_axi_awready,
    input wire [7:0] m_axi_awid,
    input wire [47:0] m_axi_awaddr,
    input wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [255:0] m_axi_wdata,
    input wire m_axi_wlast,
    input wire [0:0] m_axi_wuser,
    input wire [PWB-1:0] pwb_alloc,
    input wire [PWB-1:0] a_match,
    input wire [PWB-1:0] w0_match,
    input wire w0_fire,
    input wire [5:0] nf_idx_q
);

  // AXI WRITE HANDSHAKES
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable({m_axi_awid, m_axi_awaddr}))
  else $error("bl2_home_pwb: AW dropped or changed before ready");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable({m_axi_wdata, m_axi_wlast, m_axi_wuser}))
  else $error("bl2_home_pwb: W dropped or changed before ready");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_axi_awvalid, m_axi_wvalid}))
  else $error("bl2_home_pwb: unknown valid");

  a_awid_entry :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> int'(m_axi_awid) < PWB)
  else $error("bl2_home_pwb: write ID %0h is not a buffer entry", m_axi_awid);

  // BUFFER OCCUPANCY AND COPIES
  a_pwb_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(pwb_alloc) <= PWB)
  else $error("bl2_home_pwb: write buffer holds more than %0d lines", PWB);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) w0_fire |-> !pwb_alloc[nf_idx_q])
  else $error("bl2_home_pwb: write buffer entry allocated twice");

  a_one_copy_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(a_match))
  else $error("bl2_home_pwb: a read matched two current buffer entries");

  a_one_copy_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(w0_match))
  else $error("bl2_home_pwb: a write matched two current buffer entries");

  // AW AND W COUNTS
  // W data is read only for entries already queued for AW, so it leads AW by at most the
  // depth of that queue.
  integer aw_lines;
  integer w_lines;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lines <= 0;
      w_lines <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_lines <= aw_lines + 1;
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) w_lines <= w_lines + 1;
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_lines <= aw_lines + 4)
  else $error("bl2_home_pwb: W data far ahead of its addresses");

  // SLICE WRITE BEATS
  genvar gs;
  generate
    for (gs = 0; gs < SLICES; gs = gs + 1) begin : g_slice
      a_wr_pairs :
      assert property (@(posedge clk) disable iff (!rst_n)
          home_mwr_valid[gs] && home_mwr_ready[gs] && !home_mwr_beat[gs] |=>
          !(home_mwr_valid[gs] && home_mwr_ready[gs] && !home_mwr_beat[gs]))
      else $error("bl2_home_pwb: slice %0d write beat 0 twice in a row", gs);
    end
  endgenerate

endmodule

bind bl2_home_pwb bl2_home_pwb_chk #(
    .SLICES(SLICES),
    .PWB(PWB)
) u_bl2_home_pwb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .home_mwr_valid(home_mwr_valid),
    .home_mwr_ready(home_mwr_ready),
    .home_mwr_beat(home_mwr_beat),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wuser(m_axi_wuser),
    .pwb_alloc(pwb_alloc),
    .a_match(a_match),
    .w0_match(w0_match),
    .w0_fire(w0_fire),
    .nf_idx_q(nf_idx_q)
);
