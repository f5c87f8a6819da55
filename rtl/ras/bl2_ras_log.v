// Error log, event counters and interrupt status fed by the registered event ports
module bl2_ras_log #(
    parameter integer EVT_PORTS = 32,
    parameter integer LOST_PORTS = 1,
    parameter integer LOST_W = 4
) (
    clk,
    rst_n,
    evt_valid,
    evt_unit,
    evt_code,
    evt_addr,
    evt_syndrome,
    evt_fatal,
    evt_lost_unit,
    evt_lost_n,
    wr,
    word_q,
    wd,
    byte_mask_q,
    log_clear,
    wr_err_cnt,
    wr_fatal_cnt,
    wr_log_ovf_cnt,
    wr_ce_cnt,
    wr_int_clear,
    log_valid,
    log_fatal,
    log_overflow,
    log_unit,
    log_code,
    log_addr,
    log_synd,
    err_cnt,
    fatal_cnt,
    log_ovf_cnt,
    ce_cnt,
    unit_cnt,
    int_status
);

  `include "bl2_defs.vh"
  `include "bl2_regs.vh"

  localparam integer UNITS = BL2_UNIT_CNT_NUM;
  localparam integer PORT_CNT_W = $clog2(EVT_PORTS + 1);
  localparam integer LOST_SUM_W = LOST_W + $clog2(LOST_PORTS + 1);
  localparam integer SUM_W = ((PORT_CNT_W > LOST_SUM_W) ? PORT_CNT_W : LOST_SUM_W) + 1;

  input wire clk;
  input wire rst_n;
  input wire [EVT_PORTS-1:0] evt_valid;
  input wire [EVT_PORTS*4-1:0] evt_unit;
  input wire [EVT_PORTS*8-1:0] evt_code;
  input wire [EVT_PORTS*BL2_PA_W-1:0] evt_addr;
  input wire [EVT_PORTS*16-1:0] evt_syndrome;
  input wire [EVT_PORTS-1:0] evt_fatal;
  input wire [LOST_PORTS*4-1:0] evt_lost_unit;
  input wire [LOST_PORTS*LOST_W-1:0] evt_lost_n;  // events counted but not offered to the log
  input wire wr;  // register write in its access phase
  input wire [9:0] word_q;
  input wire [31:0] wd;
  input wire [31:0] byte_mask_q;
  input wire log_clear;
  input wire wr_err_cnt;
  input wire wr_fatal_cnt;
  input wire wr_log_ovf_cnt;
  input wire wr_ce_cnt;
  input wire wr_int_clear;
  output reg log_valid;
  output reg log_fatal;
  output reg log_overflow;
  output reg [3:0] log_unit;
  output reg [7:0] log_code;
  output reg [BL2_PA_W-1:0] log_addr;
  output reg [15:0] log_synd;
  output reg [31:0] err_cnt;
  output reg [31:0] fatal_cnt;
  output reg [31:0] log_ovf_cnt;
  output reg [31:0] ce_cnt;
  output wire [UNITS*32-1:0] unit_cnt;
  output reg [1:0] int_status;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] lanes;
    begin
      merge = (old_value & ~lanes) | (new_value & lanes);
    end
  endfunction

  // EVENT INPUTS
  // Events are registered before the log and the counters see them, because the event
  // sources arrive late from across the die.
  reg [EVT_PORTS-1:0] cnt_valid_q;
  reg [EVT_PORTS-1:0] cnt_fatal_q;
  reg [EVT_PORTS*4-1:0] cnt_unit_q;
  reg [EVT_PORTS*8-1:0] evt_code_q;
  reg [EVT_PORTS*BL2_PA_W-1:0] evt_addr_q;
  reg [EVT_PORTS*16-1:0] evt_synd_q;
  reg [LOST_PORTS*4-1:0] lost_unit_q;
  reg [LOST_PORTS*LOST_W-1:0] lost_n_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_unit_q <= {(LOST_PORTS * 4) {1'b0}};
      lost_n_q <= {(LOST_PORTS * LOST_W) {1'b0}};
      cnt_valid_q <= {EVT_PORTS{1'b0}};
      cnt_fatal_q <= {EVT_PORTS{1'b0}};
      cnt_unit_q <= {(EVT_PORTS * 4) {1'b0}};
      evt_code_q <= {(EVT_PORTS * 8) {1'b0}};
      evt_addr_q <= {(EVT_PORTS * BL2_PA_W) {1'b0}};
      evt_synd_q <= {(EVT_PORTS * 16) {1'b0}};
    end else begin
      lost_unit_q <= evt_lost_unit;
      lost_n_q <= evt_lost_n;
      cnt_valid_q <= evt_valid;
      cnt_fatal_q <= evt_fatal & evt_valid;
      cnt_unit_q <= evt_unit;
      evt_code_q <= evt_code;
      evt_addr_q <= evt_addr;
      evt_synd_q <= evt_syndrome;
    end
  end

  // EVENTS COUNTED ONLY
  // A unit that could not offer an event to the log reports it here. It counts as an event
  // that the log did not keep.
  function [LOST_SUM_W-1:0] lost_sum;
    input [LOST_PORTS*4-1:0] port_units;
    input [LOST_PORTS*LOST_W-1:0] counts;
    input all_units;
    input [3:0] unit;
    integer port;
    begin
      lost_sum = {LOST_SUM_W{1'b0}};
      for (port = 0; port < LOST_PORTS; port = port + 1) begin
        if (all_units || (port_units[port*4+:4] == unit))
          lost_sum = lost_sum + {{(LOST_SUM_W - LOST_W) {1'b0}}, counts[port*LOST_W+:LOST_W]};
      end
    end
  endfunction

  wire [LOST_SUM_W-1:0] lost_all = lost_sum(lost_unit_q, lost_n_q, 1'b1, 4'd0);
  wire lost_any = (lost_n_q != {(LOST_PORTS * LOST_W) {1'b0}});

  // ERROR LOG
  // The first event is kept. Within one cycle the lowest event port wins, and every other
  // event that arrives while the log is full sets the overflow flag.
  reg first_found;
  reg [3:0] first_unit;
  reg [7:0] first_code;
  reg [BL2_PA_W-1:0] first_addr;
  reg [15:0] first_synd;
  reg first_fatal;
  integer p;
  always @(*) begin
    first_found = 1'b0;
    first_unit  = 4'd0;
    first_code  = 8'd0;
    first_addr  = {BL2_PA_W{1'b0}};
    first_synd  = 16'd0;
    first_fatal = 1'b0;
    for (p = EVT_PORTS - 1; p >= 0; p = p - 1) begin
      if (cnt_valid_q[p]) begin
        first_found = 1'b1;
        first_unit  = cnt_unit_q[p*4+:4];
        first_code  = evt_code_q[p*8+:8];
        first_addr  = evt_addr_q[p*BL2_PA_W+:BL2_PA_W];
        first_synd  = evt_synd_q[p*16+:16];
        first_fatal = cnt_fatal_q[p];
      end
    end
  end

  wire several = ((cnt_valid_q & (cnt_valid_q - 1'b1)) != {EVT_PORTS{1'b0}});
  wire log_held = log_valid & ~log_clear;

  // An event counted only while the log is empty trails an event of its own kind that is still
  // on its way, so the overflow flag waits for the next event the log keeps.
  reg  ovf_pend_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ovf_pend_q <= 1'b0;
    else if (log_held || first_found) ovf_pend_q <= 1'b0;
    else if (lost_any) ovf_pend_q <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid <= 1'b0;
      log_fatal <= 1'b0;
      log_overflow <= 1'b0;
      log_unit <= 4'd0;
      log_code <= 8'd0;
      log_addr <= {BL2_PA_W{1'b0}};
      log_synd <= 16'd0;
    end else if (log_held) begin
      if (first_found || lost_any) log_overflow <= 1'b1;
    end else if (first_found) begin
      log_valid <= 1'b1;
      log_fatal <= first_fatal;
      log_overflow <= several || lost_any || ovf_pend_q;
      log_unit <= first_unit;
      log_code <= first_code;
      log_addr <= first_addr;
      log_synd <= first_synd;
    end else if (log_clear) begin
      log_valid <= 1'b0;
      log_overflow <= 1'b0;
    end
  end

  // EVENT COUNTING
  // Stage one is the event input register, stage two counts the events per unit and kind,
  // and stage three adds the counts. Every event is counted three cycles after it arrives.
  wire [PORT_CNT_W-1:0] err_n;
  wire [PORT_CNT_W-1:0] fatal_n;
  reg [SUM_W-1:0] err_n_q;
  reg [SUM_W-1:0] fatal_n_q;

  bl2_ras_count #(
      .N(EVT_PORTS)
  ) u_count_err (
      .bits (cnt_valid_q),
      .count(err_n)
  );

  bl2_ras_count #(
      .N(EVT_PORTS)
  ) u_count_fatal (
      .bits (cnt_fatal_q),
      .count(fatal_n)
  );

  function [31:0] bump;
    input [31:0] value;
    input [SUM_W-1:0] amount;
    reg [32:0] sum;
    begin
      sum  = {1'b0, value} + {{(33 - SUM_W) {1'b0}}, amount};
      bump = sum[32] ? 32'hFFFFFFFF : sum[31:0];
    end
  endfunction

  // Both the kept and the written value are counted up ahead of the write strobe, so the
  // strobe only selects between two finished sums.
  wire [31:0] err_kept = bump(err_cnt, err_n_q);
  wire [31:0] err_written = bump(merge(err_cnt, wd, byte_mask_q), err_n_q);
  wire [31:0] fatal_kept = bump(fatal_cnt, fatal_n_q);
  wire [31:0] fatal_written = bump(merge(fatal_cnt, wd, byte_mask_q), fatal_n_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_n_q   <= {SUM_W{1'b0}};
      fatal_n_q <= {SUM_W{1'b0}};
      err_cnt   <= 32'd0;
      fatal_cnt <= 32'd0;
    end else begin
      err_n_q <= {{(SUM_W - PORT_CNT_W) {1'b0}}, err_n} + {{(SUM_W - LOST_SUM_W) {1'b0}}, lost_all};
      fatal_n_q <= {{(SUM_W - PORT_CNT_W) {1'b0}}, fatal_n};
      err_cnt <= wr_err_cnt ? err_written : err_kept;
      fatal_cnt <= wr_fatal_cnt ? fatal_written : fatal_kept;
    end
  end

  genvar u;
  genvar q;
  generate
    for (u = 0; u < UNITS; u = u + 1) begin : gen_unit
      localparam [3:0] UNIT_NUM = u;
      localparam [11:0] UNIT_STEP = 4 * u;
      localparam [11:0] UNIT_OFFSET = BL2_REG_UNIT_CNT + UNIT_STEP;
      wire wr_unit = wr & (word_q == UNIT_OFFSET[11:2]);
      wire [EVT_PORTS-1:0] mine;
      wire [PORT_CNT_W-1:0] mine_n;
      wire [LOST_SUM_W-1:0] mine_lost = lost_sum(lost_unit_q, lost_n_q, 1'b0, UNIT_NUM);
      reg [SUM_W-1:0] mine_n_q;
      reg [31:0] total_q;
      wire [31:0] total_kept = bump(total_q, mine_n_q);
      wire [31:0] total_written = bump(merge(total_q, wd, byte_mask_q), mine_n_q);

      for (q = 0; q < EVT_PORTS; q = q + 1) begin : gen_port
        assign mine[q] = cnt_valid_q[q] & (cnt_unit_q[q*4+:4] == UNIT_NUM);
      end

      bl2_ras_count #(
          .N(EVT_PORTS)
      ) u_count (
          .bits (mine),
          .count(mine_n)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mine_n_q <= {SUM_W{1'b0}};
          total_q  <= 32'd0;
        end else begin
          mine_n_q <= {{(SUM_W - PORT_CNT_W) {1'b0}}, mine_n} + {{(SUM_W - LOST_SUM_W) {1'b0}}, mine_lost};
          total_q <= wr_unit ? total_written : total_kept;
        end
      end

      assign unit_cnt[u*32+:32] = total_q;
    end
  endgenerate

  // LOG OVERFLOW AND CORRECTED-EVENT COUNTS
  // Every event the log does not keep is counted, which is all of them while it holds an
  // event and all but the kept one otherwise.
  wire [PORT_CNT_W-1:0] all_n;
  wire [EVT_PORTS-1:0] corrected;
  wire [PORT_CNT_W-1:0] ce_n;
  reg [SUM_W-1:0] ovf_n_q;
  reg [SUM_W-1:0] ce_n_q;

  bl2_ras_count #(
      .N(EVT_PORTS)
  ) u_count_all (
      .bits (cnt_valid_q),
      .count(all_n)
  );

  generate
    for (q = 0; q < EVT_PORTS; q = q + 1) begin : gen_ce
      wire [3:0] ce_unit = cnt_unit_q[q*4+:4];
      wire [7:0] ce_code = evt_code_q[q*8+:8];
      assign corrected[q] = cnt_valid_q[q] &
          (((ce_unit == BL2_UNIT_DIR) & (ce_code == BL2_DIR_EVT_CE)) |
          ((ce_unit == BL2_UNIT_DATA) & (ce_code == BL2_DATA_EVT_CE)) |
        ((ce_unit == BL2_UNIT_LINK) & (ce_code == BL2_LINK_EVT_CORRECTED)));
    end
  endgenerate

  bl2_ras_count #(
      .N(EVT_PORTS)
  ) u_count_ce (
      .bits (corrected),
      .count(ce_n)
  );

  wire [PORT_CNT_W-1:0] not_kept = (log_held || !first_found) ? all_n : (all_n - 1'b1);
  wire [31:0] ovf_kept = bump(log_ovf_cnt, ovf_n_q);
  wire [31:0] ovf_written = bump(merge(log_ovf_cnt, wd, byte_mask_q), ovf_n_q);
  wire [31:0] ce_kept = bump(ce_cnt, ce_n_q);
  wire [31:0] ce_written = bump(merge(ce_cnt, wd, byte_mask_q), ce_n_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_n_q <= {SUM_W{1'b0}};
      ce_n_q <= {SUM_W{1'b0}};
      log_ovf_cnt <= 32'd0;
      ce_cnt <= 32'd0;
    end else begin
      ovf_n_q <= {{(SUM_W - PORT_CNT_W) {1'b0}}, not_kept} + {{(SUM_W - LOST_SUM_W) {1'b0}}, lost_all};
      ce_n_q <= {{(SUM_W - PORT_CNT_W) {1'b0}}, ce_n};
      log_ovf_cnt <= wr_log_ovf_cnt ? ovf_written : ovf_kept;
      ce_cnt <= wr_ce_cnt ? ce_written : ce_kept;
    end
  end

  // INTERRUPTS
  wire int_clear_err = wr_int_clear & byte_mask_q[0] & wd[BL2_INT_ERROR_BIT];
  wire int_clear_fatal = wr_int_clear & byte_mask_q[0] & wd[BL2_INT_FATAL_BIT];
  wire any_err = ((cnt_valid_q & ~cnt_fatal_q) != {EVT_PORTS{1'b0}}) || lost_any;
  wire any_fatal = (cnt_fatal_q != {EVT_PORTS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= 2'b00;
    end else begin
      int_status[BL2_INT_ERROR_BIT] <= any_err | (int_status[BL2_INT_ERROR_BIT] & ~int_clear_err);
      int_status[BL2_INT_FATAL_BIT] <= any_fatal |
          (int_status[BL2_INT_FATAL_BIT] & ~int_clear_fatal);
    end
  end

endmodule
