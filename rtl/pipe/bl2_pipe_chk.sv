// Assertions on pass ordering, set and port holds and results, bound to every bl2_pipe
module bl2_pipe_chk #(
    parameter integer CORES = 16,
    parameter integer SETS = 4096,
    parameter integer WAYS = 16,
    parameter integer SLICES = 4,
    parameter integer RECORD_W = 106
) (
    input wire clk,
    input wire rst_n,
    input wire dir_init_done,
    input wire grant_valid,
    input wire [4:1] stage_valid,
    input wire [RECORD_W-1:0] pass_p1,
    input wire [RECORD_W-1:0] pass_p2,
    input wire [RECORD_W-1:0] pass_p3,
    input wire [RECORD_W-1:0] pass_p4,
    input wire [6:0] readies,
    input wire direct_valid,
    input wire pipe_res_valid,
    input wire [2:0] pipe_res_class,
    input wire [3:0] pipe_res_code,
    input wire rsp6,
    input wire rsp7,
    input wire rsp8,
    input wire pipe_rsp_valid,
    input wire [2:0] pipe_rsp_status,
    input wire pipe_rsp_beat,
    input wire pipe_rsp_last,
    input wire tb0,
    input wire tb1,
    input wire dat6,
    input wire dat7,
    input wire co6,
    input wire co7,
    input wire [WAYS-1:0] match_p3,
    input wire fill_p3,
    input wire write_p3,  // bank write of a line its lookup installed
    input wire [3:0] write_way_p3
);

  `include "bl2_cmd.vh"
  `include "bl2_pass.vh"
  `include "bl2_pipe_fields.vh"

  localparam integer SLICE_BITS = (SLICES > 1) ? $clog2(SLICES) : 0;
  localparam integer SET_W = (SETS > 1) ? $clog2(SETS) : 1;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [SET_W-1:0] set_of(input [RECORD_W-1:0] pass);
    set_of = (SETS > 1) ? pass[PF_LINE+SLICE_BITS+:SET_W] : {SET_W{1'b0}};
  endfunction
  function automatic bank_write(input [RECORD_W-1:0] pass);
    bank_write = (pass[PF_CLASS+:3] == PC_REPASS) && (pass[PF_TYPE+:4] == PT_FILL) &&
        (pass[PF_STATUS+:3] == FK_WRITE);
  endfunction

  function automatic core_pass(input [RECORD_W-1:0] pass);
    core_pass = (pass[PF_CLASS+:3] == PC_NEW) || (pass[PF_CLASS+:3] == PC_STORE) ||
        (pass[PF_CLASS+:3] == PC_REPASS);
  endfunction

  function automatic relaxed(input [RECORD_W-1:0] a, input [RECORD_W-1:0] b);
    relaxed = (bank_write(a) && core_pass(b)) || (bank_write(b) && core_pass(a));
  endfunction

  function automatic same_line(input [RECORD_W-1:0] a, input [RECORD_W-1:0] b);
    same_line = (a[PF_LINE+:42] == b[PF_LINE+:42]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ONE PASS PER STAGE
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(readies))
  else $error("bl2_pipe: more than one class granted in a cycle");

  a_direct_p3_empty :
  assert property (@(posedge clk) disable iff (!rst_n) direct_valid |-> !stage_valid[3])
  else $error("bl2_pipe: direct read entered P4 behind a pass in P3");

  a_grant_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !dir_init_done |-> (readies == 7'd0))
  else $error("bl2_pipe: pass granted during the directory sweep");

  a_result_of_grant :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_res_valid |-> $past(grant_valid, 4))
  else $error("bl2_pipe: result without a pass granted four cycles before");

  a_grant_gives_result :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> ##4 pipe_res_valid)
  else $error("bl2_pipe: granted pass gave no result");

  // SET HOLD
  a_set_p1_p2 :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stage_valid[1] && stage_valid[2] && !relaxed(pass_p1, pass_p2)) |-> (set_of(
      pass_p1
  ) != set_of(
      pass_p2
  )))
  else $error("bl2_pipe: two passes to one set in P1 and P2");

  a_set_p1_p3 :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stage_valid[1] && stage_valid[3] && !relaxed(pass_p1, pass_p3)) |-> (set_of(
      pass_p1
  ) != set_of(
      pass_p3
  )))
  else $error("bl2_pipe: two passes to one set in P1 and P3");

  a_set_p1_p4 :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stage_valid[1] && stage_valid[4] && !relaxed(pass_p1, pass_p4)) |-> (set_of(
      pass_p1
  ) != set_of(
      pass_p4
  )))
  else $error("bl2_pipe: two passes to one set in P1 and P4");

  // A bank write is ordered only against passes on its own line, which it keeps four grants apart.
  a_write_line_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stage_valid[1] && ((stage_valid[2] && relaxed(pass_p1, pass_p2) &&
                         same_line(pass_p1, pass_p2)) ||
                        (stage_valid[3] && relaxed(pass_p1, pass_p3) &&
                         same_line(pass_p1, pass_p3)) ||
                        (stage_valid[4] && relaxed(pass_p1, pass_p4) &&
                         same_line(pass_p1, pass_p4)))) == 1'b0)
  else $error("bl2_pipe: a pass on a line follows its bank write by fewer than four cycles");

  // PORTS BOOKED ONCE
  a_rsp_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rsp6, rsp7, rsp8}))
  else $error("bl2_pipe: two passes drive the core response port");

  a_tb_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(tb0 && tb1))
  else $error("bl2_pipe: two tracker buffer reads in one cycle");

  a_dat_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(dat6 && dat7))
  else $error("bl2_pipe: two passes drive the tracker data port");

  a_co_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(co6 && co7))
  else $error("bl2_pipe: two passes drive the cast-out port");

  // GRANT ANSWERS
  // A first beat that is not the last carries a grant, and every grant has two beats. The
  // egress can then tell a grant from the last flag, which the data check does not reach.
  a_rsp_grant_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pipe_rsp_valid && !pipe_rsp_beat) |->
      (!pipe_rsp_last == ((pipe_rsp_status == ST_GRANT_RO) || (pipe_rsp_status == ST_GRANT_EX) ||
                          (pipe_rsp_status == ST_POISON))))
  else $error("bl2_pipe: first beat with status %0d and last flag %0b", pipe_rsp_status, pipe_rsp_last);

  // DIRECTORY CONTENT
  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid[3] |-> $onehot0(match_p3))
  else $error("bl2_pipe: a line is present in two ways of its set");

  a_fill_absent :
  assert property (@(posedge clk) disable iff (!rst_n) (stage_valid[3] && fill_p3) |-> (match_p3 == {WAYS{1'b0}}))
  else $error("bl2_pipe: fill of a line that is already present");

  a_write_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stage_valid[3] && write_p3) |-> (match_p3 == ({{(WAYS - 1) {1'b0}}, 1'b1} << write_way_p3)))
  else $error("bl2_pipe: bank write of an installed line that is not in its way");

  // A re-pass checked the port at P0, so only a first pass can be told to come back, and a
  // fill that finds a changed victim whose read it did not book.
  a_hold_first_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pipe_res_valid && pipe_res_code == RC_HOLD) |->
        ((pipe_res_class == PC_NEW) ||
         ((pass_p4[PF_TYPE+:4] == PT_FILL) && !pass_p4[PF_BANK_MASK])))
  else $error("bl2_pipe: a pass other than a first pass or an unbooked fill was held at P3");

endmodule

bind bl2_pipe bl2_pipe_chk #(
    .CORES(CORES),
    .SETS(SETS),
    .WAYS(WAYS),
    .SLICES(SLICES),
    .RECORD_W(PASS_W)
) u_pipe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dir_init_done(dir_init_done),
    .grant_valid(grant_valid),
    .stage_valid(stage_valid[4:1]),
    .pass_p1(pass_p1),
    .pass_p2(pass_p2),
    .pass_p3(pass_p3),
    .pass_p4(pass_p4),
    .readies({
      pipe_mnt_ready,
      pipe_cin_ready,
      pipe_io_ready,
      pipe_snp_ready && !direct_valid,  // a direct read enters at P4, not P0
      pipe_rep_ready,
      pipe_st_pop,
      pipe_new_ready
    }),
    .direct_valid(direct_valid),
    .pipe_res_valid(pipe_res_valid),
    .pipe_res_class(pipe_res_class),
    .pipe_res_code(pipe_res_code),
    .rsp6(rsp6),
    .rsp7(rsp7),
    .rsp8(rsp8),
    .pipe_rsp_valid(pipe_rsp_valid),
    .pipe_rsp_status(pipe_rsp_status),
    .pipe_rsp_beat(pipe_rsp_beat),
    .pipe_rsp_last(pipe_rsp_last),
    .tb0(tb0),
    .tb1(tb1),
    .dat6(dat6),
    .dat7(dat7),
    .co6(co6),
    .co7(co7),
    .match_p3(match),
    .fill_p3(((pass_p3[PF_CLASS+:3] == PC_REPASS) || (pass_p3[PF_CLASS+:3] == PC_IO)) &&
             (pass_p3[PF_TYPE+:4] == PT_FILL) && (pass_p3[PF_STATUS+:3] != FK_WRITE)),
    .write_p3((pass_p3[PF_CLASS+:3] == PC_REPASS) && (pass_p3[PF_TYPE+:4] == PT_FILL) &&
              (pass_p3[PF_STATUS+:3] == FK_WRITE)),
    .write_way_p3(pass_p3[PF_WAY+:4])
);
