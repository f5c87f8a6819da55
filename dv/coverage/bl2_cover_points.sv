// Cover points of the test plan, bound into the die for the coverage runs

// LOG EVENTS AND ERROR STATES
module bl2_cover_log #(
    parameter integer CORES = 16,
    parameter integer SLICES = 4,
    parameter integer EVT_PORTS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [EVT_PORTS-1:0] evt_valid,
    input logic [EVT_PORTS*4-1:0] evt_unit,
    input logic [EVT_PORTS*8-1:0] evt_code,
    input logic [SLICES-1:0] xi_timeout_valid,
    input logic [CORES-1:0] ras_core_fence,
    input logic [SLICES-1:0] slc_del_done,
    input logic ras_partition
);

  // one instance per event port, counted together by bin name
  for (genvar p = 0; p < EVT_PORTS; p++) begin : g_port
    wire [11:0] event_id = {evt_unit[p*4+:4], evt_code[p*8+:8]};

    covergroup cg_log_code @(posedge clk iff (rst_n && evt_valid[p]));
      option.per_instance = 0;
      cp_code : coverpoint event_id {
        bins cif_1 = {12'h001};
        bins cif_2 = {12'h002};
        bins cif_3 = {12'h003};
        bins cif_4 = {12'h004};
        bins cif_5 = {12'h005};
        bins cif_6 = {12'h006};
        bins cif_7 = {12'h007};
        bins cif_8 = {12'h008};
        bins cif_9 = {12'h009};
        bins cif_10 = {12'h00a};
        bins pipe_12h = {12'h112};
        bins dir_10h = {12'h210};
        bins dir_11h = {12'h211};
        bins data_20h = {12'h320};
        bins data_21h = {12'h321};
        bins lfc_1 = {12'h401};
        bins lfc_2 = {12'h402};
        bins xi_1 = {12'h501};
        bins xi_2 = {12'h502};
        bins freq_1 = {12'h601};
        bins freq_2 = {12'h602};
        bins freq_3 = {12'h603};
        bins freq_4 = {12'h604};
        bins freq_5 = {12'h605};
        bins freq_6 = {12'h606};
        bins freq_7 = {12'h607};
        bins freq_8 = {12'h608};
        bins freq_9 = {12'h609};
        bins freq_10 = {12'h60a};
        bins freq_11 = {12'h60b};
        bins freq_12 = {12'h60c};
        bins fsnp_1 = {12'h701};
        bins fsnp_2 = {12'h702};
        bins fsnp_3 = {12'h703};
        bins fsnp_4 = {12'h704};
        bins fsnp_5 = {12'h705};
        bins home_1 = {12'h801};
        bins home_2 = {12'h802};
        bins home_3 = {12'h803};
        bins home_4 = {12'h804};
        bins home_5 = {12'h805};
        bins home_6 = {12'h806};
        bins home_7 = {12'h807};
        bins home_8 = {12'h808};
        bins home_9 = {12'h809};
        bins home_10 = {12'h80a};
        bins io_1 = {12'h901};
        bins io_2 = {12'h902};
        bins io_4 = {12'h904};
        bins io_5 = {12'h905};
        bins link_1 = {12'ha01};
        bins link_2 = {12'ha02};
        bins link_3 = {12'ha03};
        bins link_4 = {12'ha04};
        bins link_5 = {12'ha05};
        bins link_6 = {12'ha06};
        bins link_7 = {12'ha07};
      }
    endgroup

    cg_log_code u_log_code = new();
  end

  wire fence_by_timeout = |xi_timeout_valid;
  wire line_delete_done = |slc_del_done;
  wire core_fenced = |ras_core_fence;

  covergroup cg_error_state @(posedge clk iff rst_n);
    option.per_instance = 0;
    cp_xi_timeout : coverpoint fence_by_timeout {bins fence_by_timeout = {1'b1};}
    cp_fenced : coverpoint core_fenced {bins core_fenced = {1'b1};}
    cp_partition : coverpoint ras_partition {bins partition_state = {1'b1};}
    cp_delete : coverpoint line_delete_done {bins line_delete = {1'b1};}
  endgroup

  cg_error_state u_error_state = new();

endmodule

// PORT TRAFFIC
// Responses on the core ports, and DMA bursts, strobes and occupancy on the AXI slave ports
module bl2_cover_ports #(
    parameter integer CORES = 16,
    parameter integer AXIS_PORTS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [CORES-1:0] core_rsp_valid,
    input logic [CORES-1:0] core_rsp_ready,
    input logic [CORES*3-1:0] core_rsp_status,
    input logic [CORES-1:0] core_rsp_beat,
    input logic [AXIS_PORTS-1:0] s_axi_awvalid,
    input logic [AXIS_PORTS-1:0] s_axi_awready,
    input logic [AXIS_PORTS*8-1:0] s_axi_awid,
    input logic [AXIS_PORTS*48-1:0] s_axi_awaddr,
    input logic [AXIS_PORTS*8-1:0] s_axi_awlen,
    input logic [AXIS_PORTS-1:0] s_axi_wvalid,
    input logic [AXIS_PORTS-1:0] s_axi_wready,
    input logic [AXIS_PORTS*32-1:0] s_axi_wstrb,
    input logic [AXIS_PORTS-1:0] s_axi_bvalid,
    input logic [AXIS_PORTS-1:0] s_axi_bready,
    input logic [AXIS_PORTS*8-1:0] s_axi_bid,
    input logic [AXIS_PORTS-1:0] s_axi_arvalid,
    input logic [AXIS_PORTS-1:0] s_axi_arready,
    input logic [AXIS_PORTS*8-1:0] s_axi_arid,
    input logic [AXIS_PORTS*48-1:0] s_axi_araddr,
    input logic [AXIS_PORTS*8-1:0] s_axi_arlen,
    input logic [AXIS_PORTS-1:0] s_axi_rvalid,
    input logic [AXIS_PORTS-1:0] s_axi_rready,
    input logic [AXIS_PORTS*8-1:0] s_axi_rid,
    input logic [AXIS_PORTS-1:0] s_axi_rlast,
    input logic [41:0] ras_rsv_base,
    input logic [42:0] ras_rsv_size
);

  localparam logic [2:0] ST_GRANT_RO = 3'd0;
  localparam logic [2:0] ST_GRANT_EX = 3'd1;
  localparam logic [2:0] ST_POISON = 3'd4;

  // burst classes by AxLEN: a legal burst has an even number of beats
  localparam logic [1:0] BURST_ODD_BEATS = 2'd0;
  localparam logic [1:0] BURST_ONE_LINE = 2'd1;
  localparam logic [1:0] BURST_TWO_TO_EIGHT_LINES = 2'd2;
  localparam logic [1:0] BURST_MORE_LINES = 2'd3;

  localparam logic [1:0] STROBE_NONE = 2'd0;
  localparam logic [1:0] STROBE_PARTIAL = 2'd1;
  localparam logic [1:0] STROBE_FULL = 2'd2;

  function automatic logic [1:0] burst_class(input logic [7:0] len);
    if (!len[0]) return BURST_ODD_BEATS;
    if (len == 8'd1) return BURST_ONE_LINE;
    if (len <= 8'd15) return BURST_TWO_TO_EIGHT_LINES;
    return BURST_MORE_LINES;
  endfunction

  function automatic logic in_window(input logic [47:0] addr, input logic [41:0] base, input logic [42:0] size);
    logic [42:0] line;
    line = {1'b0, addr[47:6]};
    return line >= {1'b0, base} && line < {1'b0, base} + size;
  endfunction

  // POISON ON BEAT 1
  // Beat 0 of each core's two-beat response is kept until its beat 1 is taken.
  for (genvar c = 0; c < CORES; c++) begin : g_core
    wire taken = core_rsp_valid[c] && core_rsp_ready[c];
    wire [2:0] status = core_rsp_status[c*3+:3];
    logic [2:0] first_status;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) first_status <= ST_POISON;
      else if (taken && !core_rsp_beat[c]) first_status <= status;
    end

    wire grant_first = first_status == ST_GRANT_RO || first_status == ST_GRANT_EX;

    covergroup cg_poison @(posedge clk iff (rst_n && taken && core_rsp_beat[c] && status == ST_POISON));
      option.per_instance = 0;
      cp_beat_one : coverpoint grant_first {
        bins poison_whole_line = {1'b0};
        bins poison_on_beat_1 = {1'b1};
      }
    endgroup

    cg_poison u_poison = new();
  end

  // DMA
  // Reads are in flight from the address handshake to the last read beat, and writes to the
  // write response. The counts per ID find a burst accepted behind one of its own ID.
  for (genvar p = 0; p < AXIS_PORTS; p++) begin : g_axis
    wire ar_taken = s_axi_arvalid[p] && s_axi_arready[p];
    wire r_done = s_axi_rvalid[p] && s_axi_rready[p] && s_axi_rlast[p];
    wire aw_taken = s_axi_awvalid[p] && s_axi_awready[p];
    wire w_taken = s_axi_wvalid[p] && s_axi_wready[p];
    wire b_done = s_axi_bvalid[p] && s_axi_bready[p];
    wire [7:0] ar_id = s_axi_arid[p*8+:8];
    wire [7:0] aw_id = s_axi_awid[p*8+:8];
    wire [7:0] r_id = s_axi_rid[p*8+:8];
    wire [7:0] b_id = s_axi_bid[p*8+:8];
    wire [1:0] ar_class = burst_class(s_axi_arlen[p*8+:8]);
    wire [1:0] aw_class = burst_class(s_axi_awlen[p*8+:8]);
    wire ar_window = in_window(s_axi_araddr[p*48+:48], ras_rsv_base, ras_rsv_size);
    wire aw_window = in_window(s_axi_awaddr[p*48+:48], ras_rsv_base, ras_rsv_size);
    wire [31:0] strobe = s_axi_wstrb[p*32+:32];
    wire [1:0] strobe_class = strobe == '0 ? STROBE_NONE : (&strobe ? STROBE_FULL : STROBE_PARTIAL);
    logic [4:0] reads;
    logic [4:0] writes;
    logic [4:0] reads_of_id[256];
    logic [4:0] writes_of_id[256];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads <= '0;
        writes <= '0;
        for (int id = 0; id < 256; id++) begin
          reads_of_id[id] <= '0;
          writes_of_id[id] <= '0;
        end
      end else begin
        reads <= reads + 5'(ar_taken) - 5'(r_done);
        writes <= writes + 5'(aw_taken) - 5'(b_done);
        if (ar_taken && !(r_done && r_id == ar_id)) reads_of_id[ar_id] <= reads_of_id[ar_id] + 1'b1;
        if (r_done && !(ar_taken && r_id == ar_id)) reads_of_id[r_id] <= reads_of_id[r_id] - 1'b1;
        if (aw_taken && !(b_done && b_id == aw_id)) writes_of_id[aw_id] <= writes_of_id[aw_id] + 1'b1;
        if (b_done && !(aw_taken && b_id == aw_id)) writes_of_id[b_id] <= writes_of_id[b_id] - 1'b1;
      end
    end

    wire ar_same_id = reads_of_id[ar_id] != '0 && !(r_done && r_id == ar_id && reads_of_id[ar_id] == 5'd1);
    wire aw_same_id = writes_of_id[aw_id] != '0 && !(b_done && b_id == aw_id && writes_of_id[aw_id] == 5'd1);

    covergroup cg_dma_read @(posedge clk iff (rst_n && ar_taken));
      option.per_instance = 0;
      cp_read_length : coverpoint ar_class {
        bins read_one_line = {BURST_ONE_LINE};
        bins read_two_to_eight_lines = {BURST_TWO_TO_EIGHT_LINES};
        bins read_more_lines = {BURST_MORE_LINES};
        bins read_odd_beats = {BURST_ODD_BEATS};
      }
      cp_read_window : coverpoint ar_window {bins read_window = {1'b1};}
      cp_read_same_id : coverpoint ar_same_id {bins read_behind_same_id = {1'b1};}
    endgroup

    covergroup cg_dma_write @(posedge clk iff (rst_n && aw_taken));
      option.per_instance = 0;
      cp_write_length : coverpoint aw_class {
        bins write_one_line = {BURST_ONE_LINE};
        bins write_two_to_eight_lines = {BURST_TWO_TO_EIGHT_LINES};
        bins write_more_lines = {BURST_MORE_LINES};
        bins write_odd_beats = {BURST_ODD_BEATS};
      }
      cp_write_window : coverpoint aw_window {bins write_window = {1'b1};}
      cp_write_same_id : coverpoint aw_same_id {bins write_behind_same_id = {1'b1};}
    endgroup

    covergroup cg_dma_strobe @(posedge clk iff (rst_n && w_taken));
      option.per_instance = 0;
      cp_strobe : coverpoint strobe_class {
        bins strobe_none = {STROBE_NONE};
        bins strobe_partial = {STROBE_PARTIAL};
        bins strobe_full = {STROBE_FULL};
      }
    endgroup

    covergroup cg_dma_in_flight @(posedge clk iff rst_n);
      option.per_instance = 0;
      cp_reads : coverpoint reads {bins reads_in_flight_8 = {5'd8};}
      cp_writes : coverpoint writes {bins writes_in_flight_8 = {5'd8};}
    endgroup

    cg_dma_read u_dma_read = new();
    cg_dma_write u_dma_write = new();
    cg_dma_strobe u_dma_strobe = new();
    cg_dma_in_flight u_dma_in_flight = new();
  end

endmodule

bind bl2_ras bl2_cover_log #(
    .CORES(CORES),
    .SLICES(SLICES),
    .EVT_PORTS(EVT_PORTS)
) u_cover_log (
    .clk(clk),
    .rst_n(rst_n),
    .evt_valid(evt_valid),
    .evt_unit(evt_unit),
    .evt_code(evt_code),
    .xi_timeout_valid(xi_timeout_valid),
    .ras_core_fence(ras_core_fence),
    .slc_del_done(slc_del_done),
    .ras_partition(ras_partition)
);

bind bl2_die bl2_cover_ports #(
    .CORES(CORES),
    .AXIS_PORTS(AXIS_PORTS)
) u_cover_ports (
    .clk(clk),
    .rst_n(rst_n),
    .core_rsp_valid(core_rsp_valid),
    .core_rsp_ready(core_rsp_ready),
    .core_rsp_status(core_rsp_status),
    .core_rsp_beat(core_rsp_beat),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awid(s_axi_awid),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_wstrb(s_axi_wstrb),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_bid(s_axi_bid),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_arid(s_axi_arid),
    .s_axi_araddr(s_axi_araddr),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rlast(s_axi_rlast),
    .ras_rsv_base(ras_rsv_base),
    .ras_rsv_size(ras_rsv_size)
);
