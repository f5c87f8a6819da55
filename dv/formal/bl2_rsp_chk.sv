// Every core request is answered within a bound, counted per core and tag
module bl2_rsp_chk #(
    parameter integer CORES = 16,
    parameter integer TAGS  = 64,  // tags checked, from 0
    parameter integer AGE_W = 9    // width of the bound and of each age count
) (
    input wire clk,
    input wire rst_n,
    input wire [CORES-1:0] core_req_valid,
    input wire [CORES-1:0] core_req_ready,
    input wire [CORES*6-1:0] core_req_tag,
    input wire [CORES-1:0] core_rsp_valid,
    input wire [CORES-1:0] core_rsp_ready,
    input wire [CORES*6-1:0] core_rsp_tag,
    input wire [CORES*3-1:0] core_rsp_status,
    input wire [CORES-1:0] core_rsp_beat,
    input wire [AGE_W-1:0] bound,  // cycles from the transfer to the last response beat
    input wire pause  // cycles in which no request ages
);

  `include "bl2_cmd.vh"

  wire [CORES-1:0] late;
  wire [CORES-1:0] busy;

  // BOUND IN FORCE
  // A request may have started under a larger bound than the one now set, so the largest bound
  // seen is kept until no request is outstanding.
  reg [AGE_W-1:0] held_q;
  wire [AGE_W-1:0] limit = (bound > held_q) ? bound : held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= {AGE_W{1'b0}};
    else if (busy != {CORES{1'b0}}) held_q <= limit;
    else held_q <= bound;
  end

  genvar c;
  genvar t;
  generate
    for (c = 0; c < CORES; c = c + 1) begin : g_core
      wire [5:0] tag = core_req_tag[c*6+:6];
      wire [5:0] rsp_tag = core_rsp_tag[c*6+:6];
      wire [2:0] status = core_rsp_status[c*3+:3];
      wire two_beat = (status == ST_GRANT_RO) || (status == ST_GRANT_EX) || (status == ST_POISON);
      wire rsp_last = core_rsp_valid[c] && core_rsp_ready[c] && (two_beat == core_rsp_beat[c]);
      wire [TAGS-1:0] over;
      wire [TAGS-1:0] pending;

      for (t = 0; t < TAGS; t = t + 1) begin : g_tag
        reg out_q;
        reg [AGE_W-1:0] age_q;

        // A request with the tag of an outstanding one is answered ERROR and does not restart
        // the count of the outstanding request.
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            out_q <= 1'b0;
            age_q <= {AGE_W{1'b0}};
          end else if (rsp_last && (rsp_tag == t)) begin
            out_q <= 1'b0;
          end else if (core_req_valid[c] && core_req_ready[c] && (tag == t) && !out_q) begin
            out_q <= 1'b1;
            age_q <= {AGE_W{1'b0}};
          end else if (out_q && !pause && (age_q < limit)) begin
            age_q <= age_q + 1'b1;
          end
        end

        assign over[t] = out_q && (age_q >= limit);
        assign pending[t] = out_q;
      end

      assign late[c] = (over != {TAGS{1'b0}});
      assign busy[c] = (pending != {TAGS{1'b0}});
    end
  endgenerate

  a_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) late == {CORES{1'b0}})
  else $error("bl2_rsp: request outstanding for %0d cycles", limit);

endmodule
