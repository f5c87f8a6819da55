// Slice maintenance sequencer for line delete, reserved-way walks and poison write-back
module bl2_pipe_mnt #(
    parameter integer CORES = 16,
    parameter integer SETS = 4096,
    parameter integer WAYS = 16,
    parameter integer SLICES = 4,
    parameter integer SLICE_ID = 0,
    parameter integer BACKOFF = 16
) (
    clk,
    rst_n,
    ras_del_start,
    ras_del_set,
    ras_del_way,
    ras_rsv_start,
    ras_rsv_old,
    ras_rsv_ways,
    pipe_pwb_valid,
    pipe_pwb_line,
    pipe_pwb_way,
    pipe_mnt_ready,
    pipe_res_valid,
    pipe_res_class,
    pipe_res_trk,
    pipe_res_code,
    pipe_res_xi_vec,
    pipe_res_vic_line,
    mnt_valid,
    mnt_type,
    mnt_line,
    mnt_way,
    mnt_status,
    mnt_xi_vec,
    mnt_quiet,
    mnt_act_valid,
    mnt_act_line,
    mnt_claim_valid,
    mnt_claim_line,
    mnt_pin_valid,
    mnt_pin_line,
    mnt_pin_way,
    mnt_xi_valid,
    mnt_xi_vec_out,
    mnt_xi_line,
    xi_job_ready,
    xi_done_valid,
    xi_done_class,
    xi_done_trk,
    mnt_del_done,
    mnt_rsv_done
);

  `include "bl2_defs.vh"
  `include "bl2_cmd.vh"
  `include "bl2_pass.vh"

  // SIZES
  localparam integer SLICE_BITS = (SLICES > 1) ? $clog2(SLICES) : 0;
  localparam integer SET_BITS = (SETS > 1) ? $clog2(SETS) : 0;
  localparam integer SET_W = (SET_BITS > 0) ? SET_BITS : 1;
  localparam integer LAST_SET = SETS - 1;
  localparam integer BACK_W = $clog2(BACKOFF + 1);
  localparam [BACK_W-1:0] BACK_LOAD = BACKOFF[BACK_W-1:0];
  localparam integer SLICE_LOW = (SLICES > 1) ? (SLICE_ID % SLICES) : 0;
  localparam [41:0] SLICE_FIELD = {10'd0, SLICE_LOW[31:0]};
  localparam [BL2_TRK_ID_W-1:0] XI_JOB = 6'd32;  // above the I/O and snoop job numbers

  // ENGINE STATES
  localparam [2:0] E_IDLE = 3'd0;
  localparam [2:0] E_PASS = 3'd1;  // pass offered
  localparam [2:0] E_WAIT = 3'd2;  // pass in the pipeline
  localparam [2:0] E_XI = 3'd3;  // XI job offered
  localparam [2:0] E_XI_WAIT = 3'd4;  // XI acks outstanding
  localparam [2:0] E_BACK = 3'd5;  // way in use, pass again later

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire ras_del_start;
  input wire [11:0] ras_del_set;
  input wire [3:0] ras_del_way;
  input wire ras_rsv_start;
  input wire [15:0] ras_rsv_old;
  input wire [15:0] ras_rsv_ways;
  input wire pipe_pwb_valid;
  input wire [41:0] pipe_pwb_line;
  input wire [3:0] pipe_pwb_way;
  input wire pipe_mnt_ready;
  input wire pipe_res_valid;
  input wire [2:0] pipe_res_class;
  input wire [5:0] pipe_res_trk;
  input wire [3:0] pipe_res_code;
  input wire [CORES-1:0] pipe_res_xi_vec;
  input wire [41:0] pipe_res_vic_line;
  output wire mnt_valid;
  output wire [3:0] mnt_type;
  output wire [41:0] mnt_line;
  output wire [3:0] mnt_way;
  output wire [2:0] mnt_status;
  output wire [CORES-1:0] mnt_xi_vec;
  output wire mnt_quiet;
  output wire mnt_act_valid;
  output wire [41:0] mnt_act_line;
  output wire mnt_claim_valid;  // line start held by a waiting delete
  output wire [41:0] mnt_claim_line;
  output wire mnt_pin_valid;
  output wire [41:0] mnt_pin_line;
  output wire [3:0] mnt_pin_way;
  output wire mnt_xi_valid;
  output wire [CORES-1:0] mnt_xi_vec_out;
  output wire [41:0] mnt_xi_line;
  input wire xi_job_ready;
  input wire xi_done_valid;
  input wire [2:0] xi_done_class;
  input wire [BL2_TRK_ID_W-1:0] xi_done_trk;
  output reg mnt_del_done;
  output reg mnt_rsv_done;

  function [41:0] line_of_set;
    input [SET_W-1:0] set;
    reg [41:0] wide_set;
    begin
      wide_set = (SETS > 1) ? {{(42 - SET_W) {1'b0}}, set} : 42'd0;
      line_of_set = (wide_set << SLICE_BITS) | SLICE_FIELD;
    end
  endfunction

  // The set field of DEL_CTRL is 12 bits wide at every size, and only its low bits are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] del_set_field = ras_del_set;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SET_W-1:0] del_set = (SETS > 1) ? del_set_field[SET_W-1:0] : {SET_W{1'b0}};

  // REQUESTS
  // A delete and a walk each wait here while the other one runs.
  reg del_wait_q;
  reg [SET_W-1:0] del_set_q;
  reg [3:0] del_way_q;
  reg walk_wait_q;
  reg [15:0] walk_add_q;  // ways the walk reserves
  // Builds with fewer than 16 ways leave the upper mask bits unread.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [15:0] walk_diff_q;  // ways the walk visits
  /* verilator lint_on UNUSEDSIGNAL */

  // ENGINE
  reg [2:0] state_q;
  reg walking_q;
  reg [SET_W-1:0] set_q;
  reg [3:0] way_q;
  reg [2:0] kind_q;
  reg [CORES-1:0] xi_vec_q;
  reg act_q;
  reg [41:0] act_line_q;
  reg claim_q;
  reg [41:0] claim_line_q;
  reg [BACK_W-1:0] back_q;

  wire [15:0] way_bits = ras_rsv_old ^ ras_rsv_ways;
  wire [WAYS-1:0] diff_ways = walk_diff_q[WAYS-1:0];

  // Next way of the walk in the present set, above way_q
  reg next_found;
  reg [3:0] next_way;
  reg first_found;
  reg [3:0] first_way;
  integer scan;

  always @* begin
    next_found = 1'b0;
    next_way = 4'd0;
    first_found = 1'b0;
    first_way = 4'd0;
    for (scan = WAYS - 1; scan >= 0; scan = scan - 1) begin
      if (diff_ways[scan]) begin
        first_found = 1'b1;
        first_way = scan[3:0];
        if (scan[3:0] > way_q) begin
          next_found = 1'b1;
          next_way = scan[3:0];
        end
      end
    end
  end

  wire [2:0] walk_kind_next = walk_add_q[next_way] ? DK_RSV : DK_FREE;
  wire [2:0] walk_kind_first = walk_add_q[first_way] ? DK_RSV : DK_FREE;
  wire last_set = (set_q == LAST_SET[SET_W-1:0]);

  wire own_res = pipe_res_valid && (pipe_res_class == PC_MAINT) && (pipe_res_trk == MT_DELETE);
  wire pwb_res = pipe_res_valid && (pipe_res_class == PC_MAINT) && (pipe_res_trk == MT_PWB);
  wire xi_done = xi_done_valid && (xi_done_class == PC_IO) && (xi_done_trk == XI_JOB);
  wire engine_offer = (state_q == E_PASS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      del_wait_q <= 1'b0;
      del_set_q <= {SET_W{1'b0}};
      del_way_q <= 4'd0;
      walk_wait_q <= 1'b0;
      walk_add_q <= 16'd0;
      walk_diff_q <= 16'd0;
      state_q <= E_IDLE;
      walking_q <= 1'b0;
      set_q <= {SET_W{1'b0}};
      way_q <= 4'd0;
      kind_q <= DK_DEL;
      xi_vec_q <= {CORES{1'b0}};
      act_q <= 1'b0;
      act_line_q <= 42'd0;
      claim_q <= 1'b0;
      claim_line_q <= 42'd0;
      back_q <= {BACK_W{1'b0}};
      mnt_del_done <= 1'b0;
      mnt_rsv_done <= 1'b0;
    end else begin
      mnt_del_done <= 1'b0;
      mnt_rsv_done <= 1'b0;

      if (ras_del_start) begin
        del_wait_q <= 1'b1;
        del_set_q <= del_set;
        del_way_q <= ras_del_way;
      end
      if (ras_rsv_start) begin
        walk_wait_q <= 1'b1;
        walk_add_q <= ras_rsv_ways & ~ras_rsv_old;
        walk_diff_q <= way_bits;
      end

      case (state_q)
        E_IDLE: begin
          if (del_wait_q) begin
            del_wait_q <= 1'b0;
            walking_q <= 1'b0;
            set_q <= del_set_q;
            way_q <= del_way_q;
            kind_q <= DK_DEL;
            state_q <= E_PASS;
          end else if (walk_wait_q) begin
            walk_wait_q <= 1'b0;
            set_q <= {SET_W{1'b0}};
            if (first_found) begin
              walking_q <= 1'b1;
              way_q <= first_way;
              kind_q <= walk_kind_first;
              state_q <= E_PASS;
            end else begin
              mnt_rsv_done <= 1'b1;
            end
          end
        end

        E_PASS: begin
          if (pipe_mnt_ready) state_q <= E_WAIT;
        end

        E_WAIT: begin
          if (own_res) begin
            case (pipe_res_code)
              RC_XI: begin
                act_q <= 1'b1;
                act_line_q <= pipe_res_vic_line;
                xi_vec_q <= pipe_res_xi_vec;
                state_q <= E_XI;
              end
              // A delete that meets a tracker on the line takes the DMA start hold on it, so
              // that only the trackers already there hold it back.
              RC_CONFLICT: begin
                back_q <= BACK_LOAD;
                state_q <= E_BACK;
                if (!walking_q) begin
                  claim_q <= 1'b1;
                  claim_line_q <= pipe_res_vic_line;
                end
              end
              default: begin
                // entry finished
                act_q <= 1'b0;
                claim_q <= 1'b0;
                xi_vec_q <= {CORES{1'b0}};
                if (!walking_q) begin
                  mnt_del_done <= 1'b1;
                  state_q <= E_IDLE;
                end else if (next_found) begin
                  way_q <= next_way;
                  kind_q <= walk_kind_next;
                  state_q <= E_PASS;
                end else if (!last_set) begin
                  set_q <= set_q + 1'b1;
                  way_q <= first_way;
                  kind_q <= walk_kind_first;
                  state_q <= E_PASS;
                end else begin
                  walking_q <= 1'b0;
                  mnt_rsv_done <= 1'b1;
                  state_q <= E_IDLE;
                end
              end
            endcase
          end
        end

        E_XI: begin
          if (xi_job_ready) state_q <= E_XI_WAIT;
        end

        E_XI_WAIT: begin
          if (xi_done) state_q <= E_PASS;
        end

        E_BACK: begin
          if (back_q == {BACK_W{1'b0}}) state_q <= E_PASS;
          else back_q <= back_q - 1'b1;
        end

        default: state_q <= E_IDLE;
      endcase
    end
  end

  // POISON WRITE-BACK ENTRY
  // One entry per slice. A request that finds it taken is dropped, and the next read of that
  // line asks again. A write-back told that a tracker uses the way passes again after a pause.
  reg pwb_q;
  reg pwb_busy_q;  // pass in the pipeline
  reg [41:0] pwb_line_q;
  reg [3:0] pwb_way_q;
  reg [BACK_W-1:0] pwb_back_q;
  wire pwb_offer = pwb_q && !pwb_busy_q && (pwb_back_q == {BACK_W{1'b0}}) && !engine_offer;
  wire pwb_taken = pwb_offer && pipe_mnt_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwb_q <= 1'b0;
      pwb_busy_q <= 1'b0;
      pwb_line_q <= 42'd0;
      pwb_way_q <= 4'd0;
      pwb_back_q <= {BACK_W{1'b0}};
    end else begin
      if (pwb_back_q != {BACK_W{1'b0}}) pwb_back_q <= pwb_back_q - 1'b1;
      if (!pwb_q && pipe_pwb_valid) begin
        pwb_q <= 1'b1;
        pwb_line_q <= pipe_pwb_line;
        pwb_way_q <= pipe_pwb_way;
      end else if (pwb_taken) begin
        pwb_busy_q <= 1'b1;
      end else if (pwb_res) begin
        pwb_busy_q <= 1'b0;
        if (pipe_res_code == RC_CONFLICT) pwb_back_q <= BACK_LOAD;
        else pwb_q <= 1'b0;
      end
    end
  end

  // PASS REQUEST
  assign mnt_valid = engine_offer || pwb_offer;
  assign mnt_type = engine_offer ? PT_DELETE : PT_SCRUB;
  assign mnt_line = engine_offer ? line_of_set(set_q) : pwb_line_q;
  assign mnt_way = engine_offer ? way_q : pwb_way_q;
  assign mnt_status = engine_offer ? kind_q : 3'd0;
  assign mnt_xi_vec = engine_offer ? xi_vec_q : {CORES{1'b0}};
  assign mnt_quiet = !engine_offer;

  // HOLDS AND XI JOB
  assign mnt_act_valid = act_q;
  assign mnt_act_line = act_line_q;
  assign mnt_claim_valid = claim_q;
  assign mnt_claim_line = claim_line_q;
  assign mnt_pin_valid = (state_q != E_IDLE);
  assign mnt_pin_line = line_of_set(set_q);
  assign mnt_pin_way = way_q;
  assign mnt_xi_valid = (state_q == E_XI);
  assign mnt_xi_vec_out = xi_vec_q;
  assign mnt_xi_line = act_line_q;

endmodule
