// Two links facing each other through one faulty wire per direction and region

module tb_link_pair #(
    parameter int SLICES = 4,
    parameter int DELAY = 24,
    parameter int R1_SEED = 11,  // wire seeds of die 0, die 1 takes the next
    parameter int R2_SEED = 21
) (
    clk,
    rst_n,
    die_ids,
    init_done,
    link_en,
    link_rst,
    to_link,
    replay_limit,
    stall_limit,
    lnk_up,
    fab_r1_valid,
    fab_r1_type,
    fab_r1_data,
    lnk_r1_ready,
    fab_r2_valid,
    fab_r2_type,
    fab_r2_data,
    lnk_r2_ready,
    lnk_r1_dlv_valid,
    lnk_r1_dlv_type,
    lnk_r1_dlv_beat,
    lnk_r1_dlv_data,
    fab_r1_dlv_ready,
    lnk_r2_dlv_valid,
    lnk_r2_dlv_type,
    lnk_r2_dlv_data,
    fab_r2_dlv_ready,
    lnk_tag_drop,
    lnk_evt_valid,
    lnk_evt_unit,
    lnk_evt_code,
    lnk_evt_addr,
    lnk_evt_syndrome,
    lnk_evt_fatal
);

`include "bl2_defs.vh"
`include "bl2_fabric.vh"

  localparam int R1_FLIT_W = FH_W + BL2_BEAT_W + FB_R1_ECC_W;
  localparam int R2_FLIT_W = FH_W + R2_PAY_W;

  // PORTS
  input logic clk;
  input logic rst_n;
  input logic [3:0] die_ids;  // die 1 in [3:2], die 0 in [1:0]
  input logic init_done;
  input logic [1:0] link_en;
  input logic [1:0] link_rst;
  input logic [15:0] to_link;
  input logic [7:0] replay_limit;
  input logic [15:0] stall_limit;
  output wire lnk_up[2];
  input logic [SLICES-1:0] fab_r1_valid[2];
  input logic [SLICES*3-1:0] fab_r1_type[2];
  input logic [SLICES*BL2_BEAT_W-1:0] fab_r1_data[2];
  output wire [SLICES-1:0] lnk_r1_ready[2];
  input logic [SLICES-1:0] fab_r2_valid[2];
  input logic [SLICES*3-1:0] fab_r2_type[2];
  input logic [SLICES*R2_PAY_W-1:0] fab_r2_data[2];
  output wire [SLICES-1:0] lnk_r2_ready[2];
  output wire [SLICES-1:0] lnk_r1_dlv_valid[2];
  output wire [2:0] lnk_r1_dlv_type[2];
  output wire lnk_r1_dlv_beat[2];
  output wire [BL2_BEAT_W-1:0] lnk_r1_dlv_data[2];
  input logic [SLICES-1:0] fab_r1_dlv_ready[2];
  output wire [SLICES-1:0] lnk_r2_dlv_valid[2];
  output wire [2:0] lnk_r2_dlv_type[2];
  output wire [R2_PAY_W-1:0] lnk_r2_dlv_data[2];
  input logic [SLICES-1:0] fab_r2_dlv_ready[2];
  output wire [SLICES-1:0] lnk_tag_drop[2];
  output wire [4:0] lnk_evt_valid[2];
  output wire [19:0] lnk_evt_unit[2];
  output wire [39:0] lnk_evt_code[2];
  output wire [5*BL2_PA_W-1:0] lnk_evt_addr[2];
  output wire [79:0] lnk_evt_syndrome[2];
  output wire [4:0] lnk_evt_fatal[2];

  // FLITS ON THE WIRES
  wire tx_r1_valid[2];
  wire [FH_W-1:0] tx_r1_hdr[2];
  wire [BL2_BEAT_W-1:0] tx_r1_data[2];
  wire [FB_R1_ECC_W-1:0] tx_r1_ecc[2];
  wire tx_r2_valid[2];
  wire [FH_W-1:0] tx_r2_hdr[2];
  wire [R2_PAY_W-1:0] tx_r2_data[2];
  wire rx_r1_valid[2];
  wire [R1_FLIT_W-1:0] rx_r1_flit[2];
  wire rx_r2_valid[2];
  wire [R2_FLIT_W-1:0] rx_r2_flit[2];

  // Die 0 uses its link 0 and die 1 its link 2, which face each other.
  genvar die;
  generate
    for (die = 0; die < 2; die = die + 1) begin : g_die
      bl2_link #(
          .SLICES(SLICES),
          .LINK_ID(die * 2)
      ) u_link (
          .clk(clk),
          .rst_n(rst_n),
          .die_id(die_ids[die*2+:2]),
          .init_done(init_done),
          .ras_link_en(link_en[die]),
          .ras_link_rst(link_rst[die]),
          .ras_to_link(to_link),
          .ras_replay_limit(replay_limit),
          .ras_stall_limit(stall_limit),
          .lnk_up(lnk_up[die]),
          .lnk_tx_r1_valid(tx_r1_valid[die]),
          .lnk_tx_r1_hdr(tx_r1_hdr[die]),
          .lnk_tx_r1_data(tx_r1_data[die]),
          .lnk_tx_r1_ecc(tx_r1_ecc[die]),
          .lnk_tx_r2_valid(tx_r2_valid[die]),
          .lnk_tx_r2_hdr(tx_r2_hdr[die]),
          .lnk_tx_r2_data(tx_r2_data[die]),
          .lnk_rx_r1_valid(rx_r1_valid[die]),
          .lnk_rx_r1_hdr(rx_r1_flit[die][FH_W-1:0]),
          .lnk_rx_r1_data(rx_r1_flit[die][FH_W+:BL2_BEAT_W]),
          .lnk_rx_r1_ecc(rx_r1_flit[die][FH_W+BL2_BEAT_W+:FB_R1_ECC_W]),
          .lnk_rx_r2_valid(rx_r2_valid[die]),
          .lnk_rx_r2_hdr(rx_r2_flit[die][FH_W-1:0]),
          .lnk_rx_r2_data(rx_r2_flit[die][FH_W+:R2_PAY_W]),
          .fab_r1_valid(fab_r1_valid[die]),
          .fab_r1_type(fab_r1_type[die]),
          .fab_r1_data(fab_r1_data[die]),
          .lnk_r1_ready(lnk_r1_ready[die]),
          .fab_r2_valid(fab_r2_valid[die]),
          .fab_r2_type(fab_r2_type[die]),
          .fab_r2_data(fab_r2_data[die]),
          .lnk_r2_ready(lnk_r2_ready[die]),
          .lnk_r1_dlv_valid(lnk_r1_dlv_valid[die]),
          .lnk_r1_dlv_type(lnk_r1_dlv_type[die]),
          .lnk_r1_dlv_beat(lnk_r1_dlv_beat[die]),
          .lnk_r1_dlv_data(lnk_r1_dlv_data[die]),
          .fab_r1_dlv_ready(fab_r1_dlv_ready[die]),
          .lnk_r2_dlv_valid(lnk_r2_dlv_valid[die]),
          .lnk_r2_dlv_type(lnk_r2_dlv_type[die]),
          .lnk_r2_dlv_data(lnk_r2_dlv_data[die]),
          .fab_r2_dlv_ready(fab_r2_dlv_ready[die]),
          .lnk_tag_drop(lnk_tag_drop[die]),
          .lnk_evt_valid(lnk_evt_valid[die]),
          .lnk_evt_unit(lnk_evt_unit[die]),
          .lnk_evt_code(lnk_evt_code[die]),
          .lnk_evt_addr(lnk_evt_addr[die]),
          .lnk_evt_syndrome(lnk_evt_syndrome[die]),
          .lnk_evt_fatal(lnk_evt_fatal[die]),
          .fab_reinit(1'b0),
          .fab_loss(1'b0),
          .lnk_credit_hold(),
          .lnk_credit_fail()
      );

      tb_link_wire #(
          .FLIT_W(R1_FLIT_W),
          .DATA_LSB(FH_W),
          .DATA_W(BL2_BEAT_W),
          .LAST_BIT(FH_LAST),
          .DELAY(DELAY),
          .SEED(R1_SEED + die)
      ) u_wire_r1 (
          .clk(clk),
          .in_valid(tx_r1_valid[die]),
          .in_flit({tx_r1_ecc[die], tx_r1_data[die], tx_r1_hdr[die]}),
          .out_valid(rx_r1_valid[1-die]),
          .out_flit(rx_r1_flit[1-die])
      );

      tb_link_wire #(
          .FLIT_W(R2_FLIT_W),
          .DATA_LSB(FH_W),
          .DATA_W(R2_PAY_W),
          .LAST_BIT(FH_LAST),
          .DELAY(DELAY),
          .SEED(R2_SEED + die)
      ) u_wire_r2 (
          .clk(clk),
          .in_valid(tx_r2_valid[die]),
          .in_flit({tx_r2_data[die], tx_r2_hdr[die]}),
          .out_valid(rx_r2_valid[1-die]),
          .out_flit(rx_r2_flit[1-die])
      );
    end
  endgenerate

  // LINK ORDER
  generate
    for (die = 0; die < 2; die = die + 1) begin : g_order
      bl2_link_order_chk #(
          .SLICES(SLICES),
          .DEPTH (256),
          .BOUND (65536)
      ) u_order (
          .clk(clk),
          .rst_n(rst_n),
          .tx_up(lnk_up[die]),
          .rx_up(lnk_up[1-die]),
          .fab_r1_valid(fab_r1_valid[die]),
          .fab_r1_type(fab_r1_type[die]),
          .fab_r1_data(fab_r1_data[die]),
          .lnk_r1_ready(lnk_r1_ready[die]),
          .fab_r2_valid(fab_r2_valid[die]),
          .fab_r2_type(fab_r2_type[die]),
          .fab_r2_data(fab_r2_data[die]),
          .lnk_r2_ready(lnk_r2_ready[die]),
          .lnk_r1_dlv_valid(lnk_r1_dlv_valid[1-die]),
          .lnk_r1_dlv_type(lnk_r1_dlv_type[1-die]),
          .lnk_r1_dlv_beat(lnk_r1_dlv_beat[1-die]),
          .lnk_r1_dlv_data(lnk_r1_dlv_data[1-die]),
          .fab_r1_dlv_ready(fab_r1_dlv_ready[1-die]),
          .lnk_r2_dlv_valid(lnk_r2_dlv_valid[1-die]),
          .lnk_r2_dlv_type(lnk_r2_dlv_type[1-die]),
          .lnk_r2_dlv_data(lnk_r2_dlv_data[1-die]),
          .fab_r2_dlv_ready(fab_r2_dlv_ready[1-die])
      );
    end
  endgenerate

endmodule
