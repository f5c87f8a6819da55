// Cross-interrogate egress and acknowledgment bookkeeping of one core
module bl2_cif_xi #(
    parameter integer SLICES = 4,
    parameter [3:0] CORE_ID = 4'd0
) (
    clk,
    rst_n,
    fence,
    xi_valid,
    xi_slot,
    xi_kind,
    xi_line,
    xi_hold,
    xi_fill_hold,
    xi_take,
    xi_dlv,
    xia_valid,
    xia_slot,
    core_xi_valid,
    core_xi_ready,
    core_xi_id,
    core_xi_kind,
    core_xi_line,
    core_xia_valid,
    core_xia_id,
    evt_valid,
    evt_code,
    evt_syndrome
);

  `include "bl2_defs.vh"
  `include "bl2_regs.vh"

  localparam integer SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam integer IDS = 1 << BL2_XI_ID_W;  // ids of absent slices are never set
  localparam integer SLICE_FIELD_W = BL2_XI_ID_W - BL2_XI_SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire fence;
  input wire [SLICES-1:0] xi_valid;
  input wire [SLICES*BL2_XI_SLOT_W-1:0] xi_slot;
  input wire [SLICES-1:0] xi_kind;
  input wire [SLICES*BL2_LINE_W-1:0] xi_line;
  input wire [SLICES-1:0] xi_hold;
  input wire [SLICES-1:0] xi_fill_hold;  // a fill slot holds the output register's line
  output wire [SLICES-1:0] xi_take;
  output wire [SLICES-1:0] xi_dlv;
  output wire [SLICES-1:0] xia_valid;
  output wire [BL2_XI_SLOT_W-1:0] xia_slot;
  output wire core_xi_valid;
  input wire core_xi_ready;
  output wire [BL2_XI_ID_W-1:0] core_xi_id;
  output wire core_xi_kind;
  output wire [BL2_LINE_W-1:0] core_xi_line;
  input wire core_xia_valid;
  input wire [BL2_XI_ID_W-1:0] core_xia_id;
  output reg evt_valid;
  output reg [7:0] evt_code;
  output reg [15:0] evt_syndrome;

  // OUTPUT REGISTER
  reg out_valid;
  reg out_shown;  // offered at the port and not yet taken
  reg [SLICE_W-1:0] out_slice;
  reg [BL2_XI_SLOT_W-1:0] out_slot;
  reg out_kind;
  reg [BL2_LINE_W-1:0] out_line;

  wire deliver = core_xi_valid & core_xi_ready;
  wire take_any = (xi_take != {SLICES{1'b0}});
  wire room = ~fence & (~out_valid | deliver);
  wire [SLICES-1:0] offer = xi_valid & ~xi_hold;
  wire [SLICES-1:0] allowed;
  wire [SLICES-1:0] grant;

  bl2_rr_arb #(
      .N(SLICES)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (offer & allowed),
      .adv  (room),
      .grant(grant)
  );

  assign xi_take = room ? grant : {SLICES{1'b0}};

  // WAITING SLICES
  // A slice's offer comes and goes as its XI engine turns from job to job, so a round robin
  // alone can miss it on every turn. A slice that offers and is not taken while the port has
  // room waits until it is taken, and the port may idle for a cycle or two while no slice of the
  // waiting batch offers.
  bl2_wait_batch #(
      .N(SLICES)
  ) u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .clear(fence),
      .passed(offer & ~xi_take & {SLICES{room}}),
      .stay(~xi_take),
      .allowed(allowed)
  );

  reg [SLICE_W-1:0] take_slice;
  reg [BL2_XI_SLOT_W-1:0] take_slot;
  reg take_kind;
  reg [BL2_LINE_W-1:0] take_line;
  integer i;
  always @(*) begin
    take_slice = {SLICE_W{1'b0}};
    take_slot  = {BL2_XI_SLOT_W{1'b0}};
    take_kind  = 1'b0;
    take_line  = {BL2_LINE_W{1'b0}};
    for (i = 0; i < SLICES; i = i + 1) begin
      if (grant[i]) begin
        take_slice = i[SLICE_W-1:0];
        take_slot  = xi_slot[i*BL2_XI_SLOT_W+:BL2_XI_SLOT_W];
        take_kind  = xi_kind[i];
        take_line  = xi_line[i*BL2_LINE_W+:BL2_LINE_W];
      end
    end
  end

  // PORT
  // A fill of the same line that took its slot in the cycle of the take keeps the XI back until
  // that line has left. Once offered, the XI stays at the port until the core takes it.
  wire [SLICE_FIELD_W-1:0] out_slice_field = {{(SLICE_FIELD_W - SLICE_W) {1'b0}}, out_slice};
  reg fill_ahead;
  integer f;
  always @(*) begin
    fill_ahead = 1'b0;
    for (f = 0; f < SLICES; f = f + 1) begin
      if (out_slice == f[SLICE_W-1:0]) fill_ahead = xi_fill_hold[f];
    end
  end
  assign core_xi_valid = out_valid & ~fence & (out_shown | ~fill_ahead);
  assign core_xi_id = {out_slice_field, out_slot};
  assign core_xi_kind = out_kind;
  assign core_xi_line = out_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_shown <= 1'b0;
      out_slice <= {SLICE_W{1'b0}};
      out_slot  <= {BL2_XI_SLOT_W{1'b0}};
      out_kind  <= 1'b0;
      out_line  <= {BL2_LINE_W{1'b0}};
    end else if (fence) begin
      out_valid <= 1'b0;
      out_shown <= 1'b0;
    end else if (take_any) begin
      out_valid <= 1'b1;
      out_shown <= 1'b0;
      out_slice <= take_slice;
      out_slot  <= take_slot;
      out_kind  <= take_kind;
      out_line  <= take_line;
    end else begin
      if (deliver) out_valid <= 1'b0;
      out_shown <= core_xi_valid & ~core_xi_ready;
    end
  end

  // OUTSTANDING XI IDS
  reg [IDS-1:0] pending;
  wire [SLICE_FIELD_W-1:0] ack_slice = core_xia_id[BL2_XI_ID_W-1:BL2_XI_SLOT_W];
  wire [BL2_XI_SLOT_W-1:0] ack_slot = core_xia_id[BL2_XI_SLOT_W-1:0];
  wire ack_known = pending[core_xia_id];
  wire ack_ok = core_xia_valid & ~fence & ack_known;
  wire ack_bad = core_xia_valid & (fence | ~ack_known);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= {IDS{1'b0}};
    end else if (fence) begin
      pending <= {IDS{1'b0}};
    end else begin
      if (ack_ok) pending[core_xia_id] <= 1'b0;
      if (deliver) pending[core_xi_id] <= 1'b1;
    end
  end

  // SLICE NOTICES
  // The delivery and the acknowledgment go to the slice in the cycle they happen at the port.
  // This wins back the cycle that the output register adds to an XI's round trip, and makes
  // these paths from the core's input ports into the XI engine.
  reg [SLICES-1:0] deliver_from;
  reg [SLICES-1:0] ack_to;
  integer j;
  always @(*) begin
    for (j = 0; j < SLICES; j = j + 1) begin
      deliver_from[j] = deliver & (out_slice == j[SLICE_W-1:0]);
      ack_to[j] = ack_ok & (ack_slice == j[SLICE_FIELD_W-1:0]);
    end
  end

  assign xi_dlv = deliver_from;
  assign xia_valid = ack_to;
  assign xia_slot = ack_slot;

  // EVENT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      evt_code <= 8'd0;
      evt_syndrome <= 16'd0;
    end else begin
      evt_valid <= ack_bad;
      if (ack_bad) begin
        evt_code <= fence ? BL2_CIF_EVT_XIA_FENCED : BL2_CIF_EVT_XIA_STRAY;
        evt_syndrome <= 16'd0;
        evt_syndrome[BL2_CIF_SYN_XI_ID_LSB+:BL2_XI_ID_W] <= core_xia_id;
        evt_syndrome[BL2_CIF_SYN_CORE_LSB+:4] <= CORE_ID;
        evt_syndrome[BL2_CIF_SYN_NO_RSP_BIT] <= 1'b1;
      end
    end
  end

endmodule
