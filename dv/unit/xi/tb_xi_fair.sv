// Unit test of the XI engine's job intake with one slot left, against slots freed in step with its turn
module tb_xi_fair;

  parameter int CORES = 2;
  parameter int CYCLES = 2000;  // cycles the LFC job is given
  parameter int WAIT_BOUND = 100;  // cycles within which the LFC job must load
  parameter int WATCHDOG = 20000;

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"

  localparam int SLOTS = BL2_XI_SLOTS;

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_xi_fair: watchdog expired at cycle %0d", cycle);
  end

  task automatic fail(input string what);
    errors++;
    $display("tb_xi_fair: FAIL at cycle %0d: %s", cycle, what);
  endtask

  // DUT
  logic lfc_xi_valid = 1'b0;
  logic [5:0] lfc_xi_trk = '0;
  wire xi_job_ready_lfc;
  logic io_xi_valid = 1'b0;
  logic [5:0] io_xi_trk = '0;
  wire xi_job_ready_io;
  wire [CORES-1:0] xi_out_valid;
  wire [BL2_XI_SLOT_W-1:0] xi_out_slot;
  wire xi_out_kind;
  wire [BL2_LINE_W-1:0] xi_out_line;
  logic [CORES-1:0] cif_xi_take = '0;
  logic [CORES-1:0] cif_xi_dlv = '0;
  logic [CORES-1:0] cif_xia_valid = '0;
  logic [CORES*BL2_XI_SLOT_W-1:0] cif_xia_slot = '0;
  wire xi_done_valid;
  wire [2:0] xi_done_class;
  wire [5:0] xi_done_trk;
  wire xi_early_valid;
  wire [2:0] xi_early_class;
  wire [5:0] xi_early_trk;
  wire xi_timeout_valid;
  wire [3:0] xi_timeout_core;
  wire xi_evt_valid;
  wire [7:0] xi_evt_code;
  wire [BL2_PA_W-1:0] xi_evt_addr;
  wire [15:0] xi_evt_syndrome;

  bl2_xi #(
      .CORES(CORES),
      .TRK_W(6),
      .TO_W (16)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ras_core_fence({CORES{1'b0}}),
      .ras_to_xi(16'd0),
      .lfc_xi_valid(lfc_xi_valid),
      .lfc_xi_trk(lfc_xi_trk),
      .lfc_xi_vec({{(CORES - 1) {1'b0}}, 1'b1}),
      .lfc_xi_kind(XI_INV),
      .lfc_xi_ro(1'b0),
      .lfc_xi_line(42'h100),
      .xi_job_ready_lfc(xi_job_ready_lfc),
      .io_xi_valid(io_xi_valid),
      .io_xi_trk(io_xi_trk),
      .io_xi_vec({{(CORES - 1) {1'b0}}, 1'b1}),
      .io_xi_kind(XI_INV),
      .io_xi_line(42'h200),
      .xi_job_ready_io(xi_job_ready_io),
      .xi_out_valid(xi_out_valid),
      .xi_out_slot(xi_out_slot),
      .xi_out_kind(xi_out_kind),
      .xi_out_line(xi_out_line),
      .cif_xi_take(cif_xi_take),
      .cif_xi_dlv(cif_xi_dlv),
      .cif_xia_valid(cif_xia_valid),
      .cif_xia_slot(cif_xia_slot),
      .xi_done_valid(xi_done_valid),
      .xi_done_class(xi_done_class),
      .xi_done_trk(xi_done_trk),
      .xi_early_valid(xi_early_valid),
      .xi_early_class(xi_early_class),
      .xi_early_trk(xi_early_trk),
      .xi_timeout_valid(xi_timeout_valid),
      .xi_timeout_core(xi_timeout_core),
      .xi_evt_valid(xi_evt_valid),
      .xi_evt_code(xi_evt_code),
      .xi_evt_addr(xi_evt_addr),
      .xi_evt_syndrome(xi_evt_syndrome)
  );

  // CASE
  // The I/O side always has a job waiting and fills every slot first. Core 0 takes each XI when
  // offered, and until the LFC job has loaded acks one only in a cycle in which the I/O side
  // holds the engine's turn for the next cycle, so that every slot frees in step with its turns.
  // The engine's turn register is read for that timing only. The LFC job must load within
  // WAIT_BOUND cycles and the I/O side must keep loading.
  initial begin
    automatic logic [BL2_XI_SLOT_W-1:0] owed[$];
    automatic longint lfc_from = -1;
    automatic longint lfc_loaded = -1;
    automatic int io_loads = 0;
    automatic int io_loads_waiting = 0;
    automatic bit took = 0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    io_xi_valid <= 1'b1;

    for (int n = 0; n < CYCLES + 200; n++) begin
      @(posedge clk);
      #1;
      // loads at the coming edge
      if (io_xi_valid && xi_job_ready_io) begin
        io_loads++;
        if (lfc_from >= 0 && lfc_loaded < 0) io_loads_waiting++;
        io_xi_trk <= io_xi_trk + 1'b1;
      end
      if (lfc_xi_valid && xi_job_ready_lfc) begin
        lfc_loaded = cycle;
        lfc_xi_valid <= 1'b0;
      end

      // acks, from the cycle after the take
      cif_xia_valid[0] = 1'b0;
      if (owed.size() > 0 && (lfc_loaded >= 0 || !u_dut.io_turn_q)) begin
        cif_xia_valid[0] = 1'b1;
        cif_xia_slot[0+:BL2_XI_SLOT_W] = owed.pop_front();
      end

      // core 0 takes every offer and reports its delivery a cycle later
      cif_xi_dlv[0] = took;
      took = xi_out_valid[0];
      cif_xi_take[0] = xi_out_valid[0];
      if (xi_out_valid[0]) owed.push_back(xi_out_slot);

      // the LFC job arrives once every slot holds an I/O job
      if (n == 100) begin
        lfc_xi_valid <= 1'b1;
        lfc_xi_trk <= 6'd7;
        lfc_from = cycle;
      end
    end
    io_xi_valid <= 1'b0;
    @(posedge clk);
    #1;
    cif_xi_take = '0;
    cif_xi_dlv = '0;
    cif_xia_valid = '0;
    repeat (50) @(posedge clk);

    if (lfc_loaded < 0) fail($sformatf("the LFC job did not load in %0d cycles", cycle - lfc_from));
    else if (lfc_loaded - lfc_from > WAIT_BOUND)
      fail($sformatf("the LFC job waited %0d cycles, bound %0d", lfc_loaded - lfc_from, WAIT_BOUND));
    if (io_loads < SLOTS + 20) fail($sformatf("only %0d I/O jobs loaded", io_loads));
    $display("tb_xi_fair: %0d I/O jobs loaded, %0d while the LFC job waited, LFC job waited %0d cycles",
             io_loads, io_loads_waiting, (lfc_loaded < 0) ? -1 : lfc_loaded - lfc_from);
    if (errors != 0) $fatal(1, "tb_xi_fair: FAIL with %0d errors", errors);
    $display("tb_xi_fair: PASS after %0d cycles", cycle);
    $finish;
  end

endmodule
