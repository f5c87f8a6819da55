module bl2_selftest_responder #(
    parameter int SLICES = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         req_valid,
    output logic         req_ready,
    input  logic [3:0]   req_cmd,
    input  logic [5:0]   req_tag,
    input  logic [47:0]  req_addr,
    input  logic [31:0]  req_mask,
    input  logic [255:0] req_data,
    output logic [SLICES-1:0] crd_fetch,
    output logic [SLICES-1:0] crd_store,
    output logic         rsp_valid,
    input  logic         rsp_ready,
    output logic [5:0]   rsp_tag,
    output logic [2:0]   rsp_status,
    output logic         rsp_beat,
    output logic [255:0] rsp_data,
    output logic         xi_valid,
    input  logic         xi_ready,
    output logic [5:0]   xi_id,
    output logic         xi_kind,
    output logic [41:0]  xi_line,
    input  logic         xia_valid,
    input  logic [5:0]   xia_id
);

  import bl2_tb_pkg::*;

  // One core's stand-in for the L2. It serves requests in order from its own line store,
  // so that the BFMs and the reference model can be run against each other alone.
  typedef struct {
    logic [5:0] tag;
    logic [2:0] status;
    ldata_t     data;
  } answer_t;

  ldata_t      store[line_t];
  bit          exclusive[line_t];
  answer_t     answers[$];
  bit          beat1;
  int          xi_pending = 0;
  line_t       xi_queue[$];
  int unsigned rng = 5;
  int unsigned n_xi_acks;

  function automatic ldata_t value_of(line_t line);
    return store.exists(line) ? store[line] : background(line);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready <= 1'b0;
      rsp_valid <= 1'b0;
      xi_valid <= 1'b0;
      crd_fetch <= '0;
      crd_store <= '0;
      answers.delete();
      beat1 = 0;
    end else begin
      crd_fetch <= '0;
      crd_store <= '0;
      req_ready <= 1'b1;

      // requests
      if (req_valid && req_ready) begin
        automatic line_t line = req_addr[47:6];
        automatic answer_t answer;
        automatic int slice = int'(line[1:0]);
        answer.tag = req_tag;
        answer.data = value_of(line);
        case (req_cmd)
          CMD_FETCH_RO, CMD_FETCH_CEX: answer.status = ST_GRANT_RO;
          CMD_FETCH_EX: begin
            answer.status = ST_GRANT_EX;
            if (req_addr[47:40] != 8'hff) exclusive[line] = 1;
          end
          CMD_PREFETCH, CMD_DEMOTE, CMD_UNTOUCH: answer.status = ST_DONE;
          CMD_STORE: begin
            if (exclusive.exists(line) && req_mask != 0 && req_addr[47:40] != 8'hff) begin
              store[line] = merge_half(value_of(line), req_addr[5], req_mask, req_data);
              answer.status = ST_DONE;
            end else begin
              answer.status = ST_ERROR;
            end
          end
          default: answer.status = ST_ERROR;
        endcase
        if (req_addr[47:40] == 8'hff) answer.status = ST_ERROR;
        if (req_cmd == CMD_DEMOTE || req_cmd == CMD_UNTOUCH) exclusive.delete(line);
        if (!two_beats(answer.status)) answer.data = '0;
        answers.push_back(answer);
        if (is_fetch_class(req_cmd)) crd_fetch[slice] <= 1'b1;
        else if (req_cmd <= CMD_LAST) crd_store[slice] <= 1'b1;
        if (req_cmd == CMD_FETCH_EX && answer.status == ST_GRANT_EX && xorshift(rng) % 4 == 0)
          xi_queue.push_back(line);
      end

      // responses, two beats back to back
      if (rsp_valid && rsp_ready) begin
        if (two_beats(answers[0].status) && !beat1) begin
          beat1 = 1;
        end else begin
          beat1 = 0;
          void'(answers.pop_front());
        end
      end
      if (answers.size() > 0) begin
        rsp_valid <= 1'b1;
        rsp_tag <= answers[0].tag;
        rsp_status <= answers[0].status;
        rsp_beat <= beat1;
        rsp_data <= beat1 ? answers[0].data[511:256] : answers[0].data[255:0];
      end else begin
        rsp_valid <= 1'b0;
      end

      // an invalidate for some exclusive lines once their grant has gone out
      if (xi_valid && xi_ready) begin
        xi_valid <= 1'b0;
        xi_pending++;
      end else if (!xi_valid && xi_queue.size() > 0 && answers.size() == 0 && xi_pending == 0) begin
        xi_valid <= 1'b1;
        xi_id <= 6'(xorshift(rng) % 64);
        xi_kind <= XI_INV;
        xi_line <= xi_queue.pop_front();
      end
      if (xia_valid) begin
        if (xia_id != xi_id) tb_fail("selftest", $sformatf("ack id %0d, XI id %0d", xia_id, xi_id));
        xi_pending--;
        n_xi_acks++;
        exclusive.delete(xi_line);
      end
    end
  end

endmodule

module tb_bfm_selftest;

  import bl2_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // CORE BFM AGAINST THE RESPONDER
  logic req_valid;
  logic req_ready;
  logic [3:0] req_cmd;
  logic [5:0] req_tag;
  logic [47:0] req_addr;
  logic [31:0] req_mask;
  logic [255:0] req_data;
  logic [3:0] crd_fetch;
  logic [3:0] crd_store;
  logic rsp_valid;
  logic rsp_ready;
  logic [5:0] rsp_tag;
  logic [2:0] rsp_status;
  logic rsp_beat;
  logic [255:0] rsp_data;
  logic xi_valid;
  logic xi_ready;
  logic [5:0] xi_id;
  logic xi_kind;
  logic [41:0] xi_line;
  logic xia_valid;
  logic [5:0] xia_id;
  logic core_progress;

  bl2_core_bfm #(
      .CORE_ID(0),
      .SLICES(4)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_cmd(req_cmd),
      .req_tag(req_tag),
      .req_addr(req_addr),
      .req_mask(req_mask),
      .req_data(req_data),
      .crd_fetch(crd_fetch),
      .crd_store(crd_store),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp_tag(rsp_tag),
      .rsp_status(rsp_status),
      .rsp_beat(rsp_beat),
      .rsp_data(rsp_data),
      .xi_valid(xi_valid),
      .xi_ready(xi_ready),
      .xi_id(xi_id),
      .xi_kind(xi_kind),
      .xi_line(xi_line),
      .xia_valid(xia_valid),
      .xia_id(xia_id),
      .progress(core_progress)
  );

  bl2_selftest_responder #(
      .SLICES(4)
  ) u_responder (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_cmd(req_cmd),
      .req_tag(req_tag),
      .req_addr(req_addr),
      .req_mask(req_mask),
      .req_data(req_data),
      .crd_fetch(crd_fetch),
      .crd_store(crd_store),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp_tag(rsp_tag),
      .rsp_status(rsp_status),
      .rsp_beat(rsp_beat),
      .rsp_data(rsp_data),
      .xi_valid(xi_valid),
      .xi_ready(xi_ready),
      .xi_id(xi_id),
      .xi_kind(xi_kind),
      .xi_line(xi_line),
      .xia_valid(xia_valid),
      .xia_id(xia_id)
  );

  // DMA BFM AGAINST THE MEMORY MODEL
  logic awvalid;
  logic awready;
  logic [7:0] awid;
  logic [47:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [7:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [7:0] arid;
  logic [47:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [7:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic [0:0] ruser;
  logic dma_progress;
  logic mem_progress;

  bl2_dma_bfm u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .wvalid(wvalid),
      .wready(wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .bvalid(bvalid),
      .bready(bready),
      .bid(bid),
      .bresp(bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .rvalid(rvalid),
      .rready(rready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .ruser(ruser),
      .progress(dma_progress)
  );

  bl2_axi_mem #(
      .READ_LATENCY(120)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .wvalid(wvalid),
      .wready(wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wuser(1'b0),
      .bvalid(bvalid),
      .bready(bready),
      .bid(bid),
      .bresp(bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .rvalid(rvalid),
      .rready(rready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .ruser(ruser),
      .progress(mem_progress)
  );

  bl2_watchdog u_watchdog (
      .clk(clk),
      .rst_n(rst_n),
      .progress(core_progress || dma_progress || mem_progress)
  );

  // MEASURED MEMORY LATENCY
  longint ar_cycle;
  longint first_r_cycle;
  longint cycle;
  always @(posedge clk) begin
    cycle++;
    if (arvalid && arready && ar_cycle == 0) ar_cycle = cycle;
    if (rvalid && first_r_cycle == 0) first_r_cycle = cycle;
  end

  initial begin
    line_t core_pool[$];
    line_t dma_reads[$];
    line_t dma_writes[$];
    logic [2:0] status;
    ldata_t data;
    logic [1:0] resp;
    ldata_t background_value;

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // directed core requests
    u_core.fetch_ex(42'h100, status, data);
    if (status != ST_GRANT_EX) tb_fail("selftest", "FETCH_EX not granted");
    u_core.store(42'h100, 1'b1, 32'h0000_ff0f, {8{32'hdead_beef}}, status);
    if (status != ST_DONE) tb_fail("selftest", "store not done");
    u_core.fetch_ro(42'h101, status, data);
    u_core.untouch(42'h100, status);

    // DMA against memory: first read latency, then reads and writes in flight
    u_dma.read(42'h200, 8'd1, data, resp);
    if (first_r_cycle - ar_cycle != 120)
      tb_fail("selftest", $sformatf("memory returned its first beat after %0d cycles, expected 120",
                                    first_r_cycle - ar_cycle));
    u_dma.write(42'h201, {16{32'h0123_4567}}, 64'hffff_0000_ffff_0000, 8'd2, resp);
    u_dma.read(42'h201, 8'd3, data, resp);
    background_value = background(42'h201);
    if (data[511:480] != 32'h0123_4567 || data[31:0] != background_value[31:0])
      tb_fail("selftest", "DMA partial write not merged as strobed");

    // random traffic with backpressure on both pairs
    for (int i = 0; i < 24; i++) core_pool.push_back(42'h300 + 42'(i));
    for (int i = 0; i < 16; i++) dma_reads.push_back(42'h400 + 42'(i));
    for (int i = 0; i < 16; i++) dma_writes.push_back(42'h500 + 42'(i));
    u_core.set_knobs(50, 50, 3, 10, 80);
    u_core.start_random(core_pool, 400, 5, 60);
    u_mem.ar_ready_pct = 50;
    u_mem.aw_ready_pct = 50;
    u_mem.w_ready_pct = 50;
    u_mem.r_valid_pct = 50;
    u_mem.b_valid_pct = 50;
    u_dma.set_knobs(50, 50, 70);
    u_dma.start_random(dma_reads, dma_writes, 200);
    u_core.wait_idle();
    u_dma.wait_idle();
    repeat (10) @(posedge clk);
    u_core.check_copies();
    bl2_ref_model::final_report();
    $display("selftest: core %0d requests, %0d XI acks, DMA %0d reads %0d writes",
             u_core.n_done, u_responder.n_xi_acks, u_dma.n_reads, u_dma.n_writes);
    if (u_core.n_done < 400 || u_dma.n_reads + u_dma.n_writes < 200 || u_responder.n_xi_acks == 0)
      tb_fail("selftest", "random traffic did not complete the requested operations");
    if (tb_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", tb_errors);
    $finish;
  end

endmodule
