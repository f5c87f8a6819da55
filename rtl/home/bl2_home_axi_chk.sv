// Assertions on the read side of the die memory master, bound to bl2_home_axi
module bl2_home_axi_chk #(
    parameter integer SLICES = 4,
    parameter integer LID_W = 6,
    parameter integer PLIST = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [SLICES-1:0] home_mrd_valid,
    input wire [SLICES-1:0] home_mrd_ready,
    input wire [SLICES*LID_W-1:0] home_mrd_id,
    input wire [SLICES-1:0] home_mwr_done_valid,
    input wire [SLICES-1:0] home_mret_valid,
    input wire [SLICES*LID_W-1:0] home_mret_id,
    input wire [SLICES-1:0] home_mret_beat,
    input wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [7:0] m_axi_arid,
    input wire [47:0] m_axi_araddr,
    input wire [PLIST-1:0] pl_done_match,
    input wire pwb_done_ok,
    input wire pwb_done_fail
);

  // AXI MASTER HANDSHAKES
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable({m_axi_arid, m_axi_araddr}))
  else $error("bl2_home_axi: AR dropped or changed before ready");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({m_axi_arvalid, home_mret_valid, home_mwr_done_valid}))
  else $error("bl2_home_axi: unknown valid");

  // READ ID ROUTING
  // A shadow of the outstanding reads per slice and ID checks that every returned beat goes
  // to the slice and ID that asked, once per beat.
  genvar gs;
  generate
    for (gs = 0; gs < SLICES; gs = gs + 1) begin : g_slice
      reg [(1<<LID_W)-1:0] outstanding;
      reg [(1<<LID_W)-1:0] got0;
      reg [(1<<LID_W)-1:0] got1;
      wire [LID_W-1:0] req_id = home_mrd_id[gs*LID_W+:LID_W];
      wire [LID_W-1:0] ret_id = home_mret_id[gs*LID_W+:LID_W];
      wire req_fire = home_mrd_valid[gs] && home_mrd_ready[gs];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          outstanding <= '0;
          got0 <= '0;
          got1 <= '0;
        end else begin
          if (home_mret_valid[gs]) begin
            if (home_mret_beat[gs]) got1[ret_id] <= 1'b1;
            else got0[ret_id] <= 1'b1;
            if ((home_mret_beat[gs] && got0[ret_id]) || (!home_mret_beat[gs] && got1[ret_id])) begin
              outstanding[ret_id] <= 1'b0;
              got0[ret_id] <= 1'b0;
              got1[ret_id] <= 1'b0;
            end
          end
          if (req_fire) outstanding[req_id] <= 1'b1;
        end
      end

      a_req_unique :
      assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> !outstanding[req_id])
      else $error("bl2_home_axi: slice %0d reused read ID %0d while outstanding", gs, req_id);

      a_ret_routed :
      assert property (@(posedge clk) disable iff (!rst_n)
          home_mret_valid[gs] |-> outstanding[ret_id])
      else $error("bl2_home_axi: slice %0d got data for ID %0d with no read outstanding", gs, ret_id);

      a_ret_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          home_mret_valid[gs] |-> !(home_mret_beat[gs] ? got1[ret_id] : got0[ret_id]))
      else $error("bl2_home_axi: slice %0d got beat %0d of ID %0d twice", gs, home_mret_beat[gs], ret_id);

    end
  endgenerate

  // Every ARID[5:0] is a reader (core-request trackers 0 to 47, I/O 48 to 55, snoop reads 56 to
  // 63), so only the slice field is bounded. The message prints the ID sampled at the failing
  // edge, since the action block runs after the flops have moved on.
  a_arid_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> !$isunknown(m_axi_arid) && (int'(m_axi_arid[7:6]) < SLICES))
  else $error("bl2_home_axi: read ID %0h outside the map", $sampled(m_axi_arid));

  // POISON LIST
  a_list_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pl_done_match))
  else $error("bl2_home_axi: line held twice in the poison list");

  a_list_one_update :
  assert property (@(posedge clk) disable iff (!rst_n) !(pwb_done_ok && pwb_done_fail))
  else $error("bl2_home_axi: poison list taken and cleared in one cycle");

endmodule

bind bl2_home_axi bl2_home_axi_chk #(
    .SLICES(SLICES),
    .LID_W(LID_W),
    .PLIST(PLIST)
) u_bl2_home_axi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .home_mrd_valid(home_mrd_valid),
    .home_mrd_ready(home_mrd_ready),
    .home_mrd_id(home_mrd_id),
    .home_mwr_done_valid(home_mwr_done_valid),
    .home_mret_valid(home_mret_valid),
    .home_mret_id(home_mret_id),
    .home_mret_beat(home_mret_beat),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .pl_done_match(pl_done_match),
    .pwb_done_ok(pwb_done_ok),
    .pwb_done_fail(pwb_done_fail)
);
