module bl2_fab_wire #(
    parameter int MAX_DELAY = 255
) (
    input  logic         clk,
    input  logic         a_tx_r1_valid,
    input  logic [46:0]  a_tx_r1_hdr,
    input  logic [255:0] a_tx_r1_data,
    input  logic [31:0]  a_tx_r1_ecc,
    input  logic         a_tx_r2_valid,
    input  logic [46:0]  a_tx_r2_hdr,
    input  logic [63:0]  a_tx_r2_data,
    input  logic         b_tx_r1_valid,
    input  logic [46:0]  b_tx_r1_hdr,
    input  logic [255:0] b_tx_r1_data,
    input  logic [31:0]  b_tx_r1_ecc,
    input  logic         b_tx_r2_valid,
    input  logic [46:0]  b_tx_r2_hdr,
    input  logic [63:0]  b_tx_r2_data,
    output logic         a_rx_r1_valid,
    output logic [46:0]  a_rx_r1_hdr,
    output logic [255:0] a_rx_r1_data,
    output logic [31:0]  a_rx_r1_ecc,
    output logic         a_rx_r2_valid,
    output logic [46:0]  a_rx_r2_hdr,
    output logic [63:0]  a_rx_r2_data,
    output logic         b_rx_r1_valid,
    output logic [46:0]  b_rx_r1_hdr,
    output logic [255:0] b_rx_r1_data,
    output logic [31:0]  b_rx_r1_ecc,
    output logic         b_rx_r2_valid,
    output logic [46:0]  b_rx_r2_hdr,
    output logic [63:0]  b_rx_r2_data
);

  // Plain delay in place of the wire model with its error injector, which is not on the
  // main branch yet. It keeps that model's ports and its set_delay task, and injects nothing.

  import bl2_tb_pkg::*;

  typedef struct packed {
    logic         r1_valid;
    logic [46:0]  r1_hdr;
    logic [255:0] r1_data;
    logic [31:0]  r1_ecc;
    logic         r2_valid;
    logic [46:0]  r2_hdr;
    logic [63:0]  r2_data;
  } flit_t;

  localparam int SLOTS = MAX_DELAY + 1;

  int     delay[2] = '{24, 24};
  flit_t  line_ab[SLOTS];
  flit_t  line_ba[SLOTS];
  longint cycle;

  task automatic set_delay(bit dir_ba, int cycles);
    if (cycles < 1 || cycles > MAX_DELAY) begin
      tb_fail("wire", $sformatf("wire delay %0d outside 1 to %0d", cycles, MAX_DELAY));
      return;
    end
    delay[dir_ba] = cycles;
  endtask

  initial begin
    foreach (line_ab[i]) begin
      line_ab[i] = '0;
      line_ba[i] = '0;
    end
    {a_rx_r1_valid, a_rx_r1_hdr, a_rx_r1_data, a_rx_r1_ecc, a_rx_r2_valid, a_rx_r2_hdr, a_rx_r2_data} = '0;
    {b_rx_r1_valid, b_rx_r1_hdr, b_rx_r1_data, b_rx_r1_ecc, b_rx_r2_valid, b_rx_r2_hdr, b_rx_r2_data} = '0;
  end

  // A flit sampled at one edge leaves the far end on the edge the delay names. Shortening
  // a delay while flits are on the wire could reorder them, so tests change delays only
  // before the links come up.
  always @(posedge clk) begin
    flit_t from_a;
    flit_t from_b;
    from_a = '{a_tx_r1_valid, a_tx_r1_hdr, a_tx_r1_data, a_tx_r1_ecc, a_tx_r2_valid, a_tx_r2_hdr, a_tx_r2_data};
    from_b = '{b_tx_r1_valid, b_tx_r1_hdr, b_tx_r1_data, b_tx_r1_ecc, b_tx_r2_valid, b_tx_r2_hdr, b_tx_r2_data};
    line_ab[(cycle + delay[0]) % SLOTS] = from_a;
    line_ba[(cycle + delay[1]) % SLOTS] = from_b;
    cycle++;
    {b_rx_r1_valid, b_rx_r1_hdr, b_rx_r1_data, b_rx_r1_ecc, b_rx_r2_valid, b_rx_r2_hdr, b_rx_r2_data} <=
        line_ab[cycle % SLOTS];
    {a_rx_r1_valid, a_rx_r1_hdr, a_rx_r1_data, a_rx_r1_ecc, a_rx_r2_valid, a_rx_r2_hdr, a_rx_r2_data} <=
        line_ba[cycle % SLOTS];
    line_ab[cycle % SLOTS] = '0;
    line_ba[cycle % SLOTS] = '0;
  end

endmodule
