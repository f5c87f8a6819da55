module bl2_dma_bfm #(
    parameter int PORT = 0,
    parameter int ID_W = 8,
    parameter int MAX_READS = 8,
    parameter int MAX_WRITES = 8,
    parameter int BURST_LINES = 8
) (
    input  logic            clk,
    input  logic            rst_n,
    output logic            awvalid,
    input  logic            awready,
    output logic [ID_W-1:0] awid,
    output logic [47:0]     awaddr,
    output logic [7:0]      awlen,
    output logic [2:0]      awsize,
    output logic [1:0]      awburst,
    output logic            wvalid,
    input  logic            wready,
    output logic [255:0]    wdata,
    output logic [31:0]     wstrb,
    output logic            wlast,
    input  logic            bvalid,
    output logic            bready,
    input  logic [ID_W-1:0] bid,
    input  logic [1:0]      bresp,
    output logic            arvalid,
    input  logic            arready,
    output logic [ID_W-1:0] arid,
    output logic [47:0]     araddr,
    output logic [7:0]      arlen,
    output logic [2:0]      arsize,
    output logic [1:0]      arburst,
    input  logic            rvalid,
    output logic            rready,
    input  logic [ID_W-1:0] rid,
    input  logic [255:0]    rdata,
    input  logic [1:0]      rresp,
    input  logic            rlast,
    input  logic [0:0]      ruser,
    output logic            progress
);

  import bl2_tb_pkg::*;

  // KNOBS
  int          r_ready_pct = 100;
  int          b_ready_pct = 100;
  int          valid_pct = 100;
  int          max_reads = MAX_READS;
  int          max_writes = MAX_WRITES;
  bit          expect_error[line_t];     // lines whose DMA access must not answer OKAY

  // RANDOM TRAFFIC
  line_t       read_pool[$];
  line_t       write_pool[$];
  int          rand_left = 0;
  int          rand_issue_pct = 30;
  int          rand_ids = 4;
  int unsigned rng = 1;
  bit          verbose = 0;

  typedef struct {
    int          id;
    bit          write;
    logic [ID_W-1:0] axi_id;
    line_t       line;
    ldata_t      data;
    lmask_t      strb;
    int          beats_done;
    int unsigned lo_commit;
    logic [1:0]  resp;
    logic        user;
    bit          aborted;
    longint      t_issue;
    longint      t_done;
    int          lines;                     // lines of the burst, from line on
    ldata_t      bdata[BURST_LINES];
    lmask_t      bstrb[BURST_LINES];
    int unsigned blo[BURST_LINES];
    int          wlast_beat;                // beat that carries WLAST, -1 for the last
    bit          expect_slverr;             // illegal burst, SLVERR on every beat or on B
    bit          no_check;                  // the test checks the data itself
  } dma_op_t;

  dma_op_t     ar_q[$];
  dma_op_t     aw_q[$];
  dma_op_t     w_q[$];
  dma_op_t     rd_out[$];
  dma_op_t     wr_out[$];
  dma_op_t     done_ops[int];
  int          next_id = 1;
  int          w_beat;
  longint      cycle;
  int unsigned n_reads;
  int unsigned n_writes;

  initial begin
    automatic int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = seed_mix(seed, 40 + PORT);
    verbose = $test$plusargs("verbose");
  end

  function automatic int unsigned rnd(int unsigned range);
    return range == 0 ? 0 : xorshift(rng) % range;
  endfunction

  function automatic string who();
    return $sformatf("dma %0d", PORT);
  endfunction

  // TASK INTERFACE
  function automatic int post_read(line_t line, logic [ID_W-1:0] axi_id);
    dma_op_t op;
    op = '{default: '0};
    op.id = next_id++;
    op.write = 0;
    op.axi_id = axi_id;
    op.line = line;
    op.lines = 1;
    op.wlast_beat = -1;
    op.t_issue = cycle;
    ar_q.push_back(op);
    return op.id;
  endfunction

  function automatic int post_write(line_t line, ldata_t data, lmask_t strb, logic [ID_W-1:0] axi_id);
    dma_op_t op;
    op = '{default: '0};
    op.id = next_id++;
    op.write = 1;
    op.axi_id = axi_id;
    op.line = line;
    op.data = data;
    op.strb = strb;
    op.lines = 1;
    op.bdata[0] = data;
    op.bstrb[0] = strb;
    op.wlast_beat = -1;
    op.t_issue = cycle;
    aw_q.push_back(op);
    return op.id;
  endfunction

  task automatic wait_op(int id, output dma_op_t result);
    while (!done_ops.exists(id)) @(posedge clk);
    result = done_ops[id];
    done_ops.delete(id);
  endtask

  task automatic read(line_t line, logic [ID_W-1:0] axi_id, output ldata_t data, output logic [1:0] resp);
    dma_op_t result;
    wait_op(post_read(line, axi_id), result);
    data = result.data;
    resp = result.resp;
  endtask

  task automatic write(line_t line, ldata_t data, lmask_t strb, logic [ID_W-1:0] axi_id, output logic [1:0] resp);
    dma_op_t result;
    wait_op(post_write(line, data, strb, axi_id), result);
    resp = result.resp;
  endtask

  // MULTI-LINE BURSTS
  // A burst of several lines is checked line by line against the reference model. An
  // illegal burst (one that crosses 4 KB or misplaces WLAST) must be answered SLVERR and
  // leaves the model unchanged.
  function automatic int post_burst_read(line_t line, int lines, logic [ID_W-1:0] axi_id,
                                         bit expect_slverr, bit no_check);
    dma_op_t op;
    op = '{default: '0};
    op.id = next_id++;
    op.axi_id = axi_id;
    op.line = line;
    op.lines = lines;
    op.wlast_beat = -1;
    op.expect_slverr = expect_slverr;
    op.no_check = no_check;
    op.t_issue = cycle;
    ar_q.push_back(op);
    return op.id;
  endfunction

  function automatic int post_burst_write(line_t line, int lines, ldata_t data[BURST_LINES],
                                          lmask_t strb[BURST_LINES], logic [ID_W-1:0] axi_id,
                                          int wlast_beat, bit expect_slverr);
    dma_op_t op;
    op = '{default: '0};
    op.id = next_id++;
    op.write = 1;
    op.axi_id = axi_id;
    op.line = line;
    op.lines = lines;
    op.bdata = data;
    op.bstrb = strb;
    op.data = data[0];
    op.strb = strb[0];
    op.wlast_beat = wlast_beat;
    op.expect_slverr = expect_slverr;
    op.t_issue = cycle;
    aw_q.push_back(op);
    return op.id;
  endfunction

  function automatic void take_result(int id, output bit done, output logic [1:0] resp,
                                     output logic user, output ldata_t data[BURST_LINES]);
    done = done_ops.exists(id);
    resp = '0;
    user = 1'b0;
    data = '{default: '0};
    if (done) begin
      resp = done_ops[id].resp;
      user = done_ops[id].user;
      data = done_ops[id].bdata;
      done_ops.delete(id);
    end
  endfunction

  function automatic bit idle();
    return ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && rd_out.size() == 0 &&
           wr_out.size() == 0 && rand_left == 0;
  endfunction

  task automatic wait_idle();
    while (!idle()) @(posedge clk);
  endtask

  // CALLS FROM THE TEST DISPATCH
  function automatic void post_read_id(line_t line, logic [ID_W-1:0] axi_id, output int id);
    id = post_read(line, axi_id);
  endfunction

  function automatic void post_write_id(line_t line, ldata_t data, lmask_t strb, logic [ID_W-1:0] axi_id,
                                        output int id);
    id = post_write(line, data, strb, axi_id);
  endfunction

  function automatic void post_burst_read_id(line_t line, int lines, logic [ID_W-1:0] axi_id,
                                            bit expect_slverr, bit no_check, output int id);
    id = post_burst_read(line, lines, axi_id, expect_slverr, no_check);
  endfunction

  function automatic void post_burst_write_id(line_t line, int lines, ldata_t data[BURST_LINES],
                                             lmask_t strb[BURST_LINES], logic [ID_W-1:0] axi_id,
                                             int wlast_beat, bit expect_slverr, output int id);
    id = post_burst_write(line, lines, data, strb, axi_id, wlast_beat, expect_slverr);
  endfunction

  function automatic void dump_state();
    foreach (rd_out[i])
      $display("  dma %0d read ID %0d %s issued at %0d, %0d beats in", PORT, rd_out[i].axi_id,
               bl2_ref_model::lname(rd_out[i].line), rd_out[i].t_issue, rd_out[i].beats_done);
    foreach (wr_out[i])
      $display("  dma %0d write ID %0d %s issued at %0d", PORT, wr_out[i].axi_id,
               bl2_ref_model::lname(wr_out[i].line), wr_out[i].t_issue);
    if (ar_q.size() + aw_q.size() > 0)
      $display("  dma %0d %0d reads and %0d writes not yet issued", PORT, ar_q.size(), aw_q.size());
  endfunction

  function automatic void is_idle(output bit value);
    value = idle();
  endfunction

  function automatic void set_knobs(int r_pct, int b_pct, int v_pct);
    r_ready_pct = r_pct;
    b_ready_pct = b_pct;
    valid_pct = v_pct;
  endfunction

  function automatic void start_random(line_t reads[$], line_t writes[$], int count);
    read_pool = reads;
    write_pool = writes;
    rand_left = count;
  endfunction

  function automatic bit line_busy(line_t line);
    foreach (ar_q[i]) if (ar_q[i].line == line) return 1;
    foreach (aw_q[i]) if (aw_q[i].line == line) return 1;
    foreach (rd_out[i]) if (rd_out[i].line == line) return 1;
    foreach (wr_out[i]) if (wr_out[i].line == line) return 1;
    return 0;
  endfunction

  // Random traffic keeps one access per line in flight, so that the reference model
  // can order each DMA write against the reads of the same line.
  function automatic void random_step();
    line_t line;
    bit do_write = write_pool.size() > 0 && (read_pool.size() == 0 || rnd(2) == 1);
    if (do_write) line = write_pool[rnd(write_pool.size())];
    else if (read_pool.size() > 0) line = read_pool[rnd(read_pool.size())];
    else return;
    if (line_busy(line)) return;
    if (do_write) begin
      ldata_t data;
      lmask_t strb;
      for (int i = 0; i < 16; i++) data[i*32 +: 32] = xorshift(rng);
      case (rnd(3))
        0: strb = '1;
        1: strb = {xorshift(rng), xorshift(rng)};
        default: strb = lmask_t'(64'hff) << (8 * rnd(8));
      endcase
      void'(post_write(line, data, strb, ID_W'(rnd(rand_ids))));
    end else begin
      void'(post_read(line, ID_W'(rnd(rand_ids))));
    end
    rand_left--;
  endfunction

  function automatic int find_oldest(ref dma_op_t list[$], input logic [ID_W-1:0] axi_id);
    for (int i = 0; i < list.size(); i++) if (list[i].axi_id == axi_id) return i;
    return -1;
  endfunction

  function automatic bit data_pending(int id);
    foreach (w_q[i]) if (w_q[i].id == id) return 1;
    return 0;
  endfunction

  function automatic void drop_all();
    foreach (ar_q[i]) begin ar_q[i].aborted = 1; done_ops[ar_q[i].id] = ar_q[i]; end
    foreach (aw_q[i]) begin aw_q[i].aborted = 1; done_ops[aw_q[i].id] = aw_q[i]; end
    foreach (rd_out[i]) begin rd_out[i].aborted = 1; done_ops[rd_out[i].id] = rd_out[i]; end
    foreach (wr_out[i]) begin wr_out[i].aborted = 1; done_ops[wr_out[i].id] = wr_out[i]; end
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    rd_out.delete();
    wr_out.delete();
    w_beat = 0;
    rand_left = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_all();
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      arvalid <= 1'b0;
      rready <= 1'b0;
      bready <= 1'b0;
      progress <= 1'b0;
    end else begin
      automatic bit moved = 0;
      cycle++;

      // address handshakes
      if (arvalid && arready) begin
        automatic dma_op_t op = ar_q.pop_front();
        moved = 1;
        op.lo_commit = bl2_ref_model::commits_of(op.line);
        for (int i = 0; i < op.lines; i++) op.blo[i] = bl2_ref_model::commits_of(op.line + line_t'(i));
        rd_out.push_back(op);
      end
      if (awvalid && awready) begin
        automatic dma_op_t op = aw_q.pop_front();
        moved = 1;
        w_q.push_back(op);
        wr_out.push_back(op);
      end

      // write data in address order
      if (wvalid && wready) begin
        moved = 1;
        w_beat++;
        if (w_beat == 2 * w_q[0].lines) begin
          void'(w_q.pop_front());
          w_beat = 0;
        end
      end

      // read data
      if (rvalid && rready) begin
        automatic int index = find_oldest(rd_out, rid);
        moved = 1;
        if (index < 0) begin
          tb_fail(who(), $sformatf("read data with ID %0d and no read outstanding", rid));
        end else begin
          automatic int beat = rd_out[index].beats_done;
          if (beat[0] == 1'b0) rd_out[index].bdata[beat / 2][255:0] = rdata;
          else rd_out[index].bdata[beat / 2][511:256] = rdata;
          if (rd_out[index].expect_slverr && rresp != 2'b10)
            tb_fail(who(), $sformatf("beat %0d of illegal read ID %0d answered resp %0d, expected SLVERR", beat, rid, rresp));
          if (rresp != 2'b00) rd_out[index].resp = rresp;
          if (ruser[0]) rd_out[index].user = 1'b1;
          rd_out[index].beats_done++;
          if (rlast != (rd_out[index].beats_done == 2 * rd_out[index].lines))
            tb_fail(who(), $sformatf("RLAST %0d on beat %0d of ID %0d", rlast, rd_out[index].beats_done, rid));
          if (rd_out[index].beats_done == 2 * rd_out[index].lines) begin
            automatic dma_op_t op = rd_out[index];
            rd_out.delete(index);
            op.data = op.bdata[0];
            op.t_done = cycle;
            n_reads++;
            if (!op.expect_slverr && !op.no_check) begin
              if (op.lines > 1) begin
                if (op.resp != 2'b00 || op.user)
                  tb_fail(who(), $sformatf("burst read of %0d lines from %s answered resp %0d poison %0d",
                                           op.lines, bl2_ref_model::lname(op.line), op.resp, op.user));
                else
                  for (int i = 0; i < op.lines; i++)
                    bl2_ref_model::check_read(who(), op.line + line_t'(i), op.bdata[i], op.blo[i]);
              end else if (expect_error.exists(op.line)) begin
                if (op.resp == 2'b00 && !op.user)
                  tb_fail(who(), $sformatf("read of %s answered OKAY without poison", bl2_ref_model::lname(op.line)));
              end else if (op.resp != 2'b00 || op.user) begin
                tb_fail(who(), $sformatf("read of %s answered resp %0d poison %0d", bl2_ref_model::lname(op.line), op.resp, op.user));
              end else begin
                bl2_ref_model::check_read(who(), op.line, op.data, op.lo_commit);
              end
            end
            done_ops[op.id] = op;
          end
        end
      end

      // write responses
      if (bvalid && bready) begin
        automatic int index = find_oldest(wr_out, bid);
        moved = 1;
        if (index < 0) begin
          tb_fail(who(), $sformatf("write response with ID %0d and no write outstanding", bid));
        end else if (data_pending(wr_out[index].id)) begin
          tb_fail(who(), $sformatf("write response for ID %0d before its data was sent", bid));
        end else begin
          automatic dma_op_t op = wr_out[index];
          wr_out.delete(index);
          op.resp = bresp;
          op.t_done = cycle;
          n_writes++;
          if (verbose)
            $display("%0d: dma %0d write ID %0d %s strobes %h resp %0d", cycle, PORT, op.axi_id,
                     bl2_ref_model::lname(op.line), op.strb, bresp);
          if (op.expect_slverr) begin
            if (bresp != 2'b10)
              tb_fail(who(), $sformatf("illegal write burst of %0d lines from %s answered resp %0d, expected SLVERR",
                                       op.lines, bl2_ref_model::lname(op.line), bresp));
          end else if (op.lines > 1) begin
            if (bresp != 2'b00)
              tb_fail(who(), $sformatf("burst write of %0d lines from %s answered resp %0d",
                                       op.lines, bl2_ref_model::lname(op.line), bresp));
            else
              for (int i = 0; i < op.lines; i++)
                bl2_ref_model::dma_write_done(op.line + line_t'(i), op.bstrb[i], op.bdata[i]);
          end else if (expect_error.exists(op.line)) begin
            if (bresp == 2'b00)
              tb_fail(who(), $sformatf("write of %s answered OKAY", bl2_ref_model::lname(op.line)));
          end else if (bresp != 2'b00) begin
            tb_fail(who(), $sformatf("write of %s answered resp %0d", bl2_ref_model::lname(op.line), bresp));
          end else begin
            bl2_ref_model::dma_write_done(op.line, op.strb, op.data);
          end
          done_ops[op.id] = op;
        end
      end

      if (rand_left > 0 && rnd(100) < rand_issue_pct) random_step();

      // drive the channels
      if (!(arvalid && !arready)) begin
        if (ar_q.size() > 0 && rd_out.size() < max_reads && rnd(100) < valid_pct) begin
          arvalid <= 1'b1;
          arid <= ar_q[0].axi_id;
          araddr <= {ar_q[0].line, 6'b0};
          arlen <= 8'(2 * ar_q[0].lines - 1);
        end else begin
          arvalid <= 1'b0;
        end
      end
      if (!(awvalid && !awready)) begin
        if (aw_q.size() > 0 && wr_out.size() < max_writes && rnd(100) < valid_pct) begin
          awvalid <= 1'b1;
          awid <= aw_q[0].axi_id;
          awaddr <= {aw_q[0].line, 6'b0};
          awlen <= 8'(2 * aw_q[0].lines - 1);
        end else begin
          awvalid <= 1'b0;
        end
      end
      if (!(wvalid && !wready)) begin
        if (w_q.size() > 0 && rnd(100) < valid_pct) begin
          wvalid <= 1'b1;
          wdata <= w_beat[0] == 1'b0 ? w_q[0].bdata[w_beat / 2][255:0] : w_q[0].bdata[w_beat / 2][511:256];
          wstrb <= w_beat[0] == 1'b0 ? w_q[0].bstrb[w_beat / 2][31:0] : w_q[0].bstrb[w_beat / 2][63:32];
          wlast <= w_q[0].wlast_beat < 0 ? w_beat == 2 * w_q[0].lines - 1 : w_beat == w_q[0].wlast_beat;
        end else begin
          wvalid <= 1'b0;
        end
      end
      rready <= rnd(100) < r_ready_pct;
      bready <= rnd(100) < b_ready_pct;
      progress <= moved;
    end
  end

  assign awsize = 3'd5;
  assign awburst = 2'b01;
  assign arsize = 3'd5;
  assign arburst = 2'b01;

endmodule
