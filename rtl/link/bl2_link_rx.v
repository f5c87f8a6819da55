// Receive side of one link region with ECC and CRC checks, the selective-repeat window and naks
module bl2_link_rx #(
    parameter integer PAY_W = 256,
    parameter integer ECC_EN = 1,
    parameter integer ECC_IN_W = 32,
    parameter integer MULTI_EN = 1,
    parameter [2:0] MULTI_TYPE = 3'd3,
    parameter [2:0] INIT_TYPE = 3'd7,
    parameter [7:0] TYPES_OK = 8'b1000_1111,
    parameter integer OUT_DEPTH = 4,
    parameter integer OUT_HEAD_REG = 0,  // output queue head from a register of its own
    parameter integer NAK_DEPTH = 8,
    parameter integer TAGS = 16
) (
    clk,
    rst_n,
    listen,
    up,
    dlv_en,
    rx_valid,
    rx_hdr,
    rx_data,
    rx_ecc,
    init_seen,
    init_ack,
    init_die,
    init_credit,
    peer_ack_valid,
    peer_ack,
    peer_held,
    peer_nak_valid,
    peer_nak,
    peer_nak_slot_early,
    ack_value,
    ack_held,
    ack_req,
    ack_sent,
    nak_valid,
    nak_seq,
    nak_taken,
    clear_done,
    dlv_valid,
    dlv_type,
    dlv_beat,
    dlv_last,
    dlv_data,
    dlv_ref,
    tag_refs,
    tag_write_hot,
    tag_write_ref,
    tag_head,
    dlv_head_hit,
    dlv_ready,
    evt_msg_valid,
    evt_msg_code,
    evt_msg_seq,
    evt_corrected
);

`include "bl2_fabric.vh"

  localparam integer SLOTS = 1 << LK_SLOT_W;
  localparam integer FLITS = (MULTI_EN != 0) ? 2 : 1;
  localparam integer BUF_AW = (MULTI_EN != 0) ? LK_SLOT_W + 1 : LK_SLOT_W;
  localparam integer BUF_W = (MULTI_EN != 0) ? PAY_W + FB_DREF_W : PAY_W;
  localparam integer WORDS = PAY_W / 64;
  localparam integer OUT_W = FB_DREF_W + PAY_W + 3 + 2;
  localparam integer OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire listen;
  input wire up;
  input wire dlv_en;  // deliveries allowed, only ever while up
  input wire rx_valid;
  input wire [FH_W-1:0] rx_hdr;
  input wire [PAY_W-1:0] rx_data;
  input wire [ECC_IN_W-1:0] rx_ecc;
  output reg init_seen;
  output reg init_ack;
  output reg [1:0] init_die;
  output reg init_credit;
  output wire peer_ack_valid;
  output wire [FB_MSEQ_W-1:0] peer_ack;
  output wire peer_held;
  output wire peer_nak_valid;
  output wire [FB_MSEQ_W-1:0] peer_nak;
  output wire [LK_SLOT_W-1:0] peer_nak_slot_early;
  output wire [FB_MSEQ_W-1:0] ack_value;
  output wire ack_held;
  output reg ack_req;
  input wire ack_sent;
  output wire nak_valid;
  output wire [FB_MSEQ_W-1:0] nak_seq;
  input wire nak_taken;
  output wire clear_done;
  output wire dlv_valid;
  output wire [2:0] dlv_type;
  output wire dlv_beat;
  output wire dlv_last;
  output wire [PAY_W-1:0] dlv_data;
  output wire [FB_DREF_W-1:0] dlv_ref;  // beat 0 of a two-flit message: its tag reference
  // Region 2 keeps no references, so the tag inputs go unread there.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TAGS*FB_DREF_W-1:0] tag_refs;  // the receive tag queue's entries
  input wire [TAGS-1:0] tag_write_hot;  // entry written now, if any
  input wire [FB_DREF_W-1:0] tag_write_ref;
  input wire [TAGS-1:0] tag_head;  // the oldest live entry one-hot, zero when none
  /* verilator lint_on UNUSEDSIGNAL */
  output wire dlv_head_hit;  // dlv_ref equals the oldest live entry's reference
  input wire dlv_ready;
  output reg evt_msg_valid;
  output reg [7:0] evt_msg_code;
  output reg [FB_MSEQ_W-1:0] evt_msg_seq;
  output reg evt_corrected;

  // INPUT REGISTERS
  reg in_valid_q;
  reg [FH_W-1:0] in_hdr_q;
  reg [PAY_W-1:0] in_data_q;

  // Region 2 has no check bits and one flit per message, so some stage bits go unread there.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ECC_IN_W-1:0] in_ecc_q;
  reg w_beat_q;
  wire [8*WORDS-1:0] word_syndrome;
  wire [OUT_CNT_W-1:0] out_count;
  wire out_full;
  wire [$clog2(NAK_DEPTH+1)-1:0] fresh_count;
  wire [$clog2(NAK_DEPTH+1)-1:0] repeat_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_hdr_q <= {FH_W{1'b0}};
    end else begin
      in_valid_q <= listen & rx_valid;
      in_hdr_q <= rx_hdr;
    end
  end

  always @(posedge clk) begin
    in_data_q <= rx_data;
    in_ecc_q <= rx_ecc;
  end

  // ECC CORRECTION
  wire [PAY_W-1:0] fixed_data;
  wire [WORDS-1:0] word_sbe;
  wire [WORDS-1:0] word_dbe;

  genvar word;
  generate
    if (ECC_EN != 0) begin : g_ecc
      for (word = 0; word < WORDS; word = word + 1) begin : g_word
        bl2_secded_dec #(
            .DATA_W(64)
        ) u_dec (
            .data(in_data_q[word*64+:64]),
            .check(in_ecc_q[word*8+:8]),
            .data_out(fixed_data[word*64+:64]),
            .syndrome(word_syndrome[word*8+:8]),
            .sbe(word_sbe[word]),
            .dbe(word_dbe[word])
        );
      end
    end else begin : g_no_ecc
      assign fixed_data = in_data_q;
      assign word_sbe = {WORDS{1'b0}};
      assign word_dbe = {WORDS{1'b0}};
      assign word_syndrome = {8 * WORDS{1'b0}};
    end
  endgenerate

  wire flit_sbe = in_valid_q & (|word_sbe);
  wire flit_dbe = |word_dbe;

  // FRAMING AND CRC
  // Flits are framed by their last bit. A two-flit message must arrive in consecutive cycles with
  // the same type and number, and anything else ends the message as bad.
  reg in_msg_q;
  reg [2:0] msg_type_q;
  reg [FB_MSEQ_W-1:0] msg_seq_q;
  reg msg_bad_q;
  reg [15:0] crc_run_q;

  wire [2:0] flit_type = in_hdr_q[FH_TYPE_LSB+:3];
  wire [FB_MSEQ_W-1:0] flit_seq = in_hdr_q[FH_MSEQ_LSB+:FB_MSEQ_W];
  wire flit_last = in_hdr_q[FH_LAST];
  wire flit_multi = (MULTI_EN != 0) && (flit_type == MULTI_TYPE);
  wire flit_type_ok = TYPES_OK[flit_type];

  wire [15:0] crc_calc;

  bl2_crc16 #(
      .DATA_W(LK_FLIT_CRC_W + PAY_W)
  ) u_crc (
      .crc_in(in_msg_q ? crc_run_q : LK_CRC_INIT),
      .data({in_hdr_q[LK_FLIT_CRC_W-1:0], fixed_data}),
      .crc_out(crc_calc)
  );

  wire crc_match = (crc_calc == in_hdr_q[FH_CRC_LSB+:FB_CRC_W]);
  wire first_single = in_valid_q & ~in_msg_q & flit_last;
  wire first_open = in_valid_q & ~in_msg_q & ~flit_last & flit_multi;
  wire first_stray = in_valid_q & ~in_msg_q & ~flit_last & ~flit_multi;
  wire second_flit = in_valid_q & in_msg_q;
  wire truncated = ~in_valid_q & in_msg_q;

  wire done_now = first_single | first_stray | second_flit | truncated;
  wire good_single = first_single & flit_type_ok & ~flit_multi & ~flit_dbe & crc_match;
  wire good_second = second_flit & ~msg_bad_q & ~flit_dbe & crc_match & flit_last &
                     (flit_type == msg_type_q) & (flit_seq == msg_seq_q);
  wire good_now = good_single | good_second;
  wire pass_now;

  // A flit may be written to its slot before its message has checked. The slot is free, so a
  // bad flit only leaves data that the good copy overwrites.
  wire flit_numbered = (flit_type != 3'd0) & (flit_type != INIT_TYPE) & flit_type_ok;
  wire flit_beat = in_msg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_msg_q <= 1'b0;
      msg_type_q <= 3'd0;
      msg_seq_q <= {FB_MSEQ_W{1'b0}};
      msg_bad_q <= 1'b0;
      crc_run_q <= LK_CRC_INIT;
    end else begin
      in_msg_q <= first_open;
      if (first_open) begin
        msg_type_q <= flit_type;
        msg_seq_q <= flit_seq;
        msg_bad_q <= flit_dbe;
        crc_run_q <= crc_calc;
      end
    end
  end

  // MESSAGE STAGE
  reg m_done_q;
  reg m_good_q;
  reg [2:0] m_type_q;
  reg [FB_MSEQ_W-1:0] m_seq_q;
  reg [FH_W-1:0] m_hdr_q;
  reg m_init_ack_q;
  reg [1:0] m_init_die_q;
  reg m_init_credit_q;
  reg m_sbe_q;
  reg m_pass_q;
  reg w_valid_q;
  reg [FB_MSEQ_W-1:0] w_seq_q;
  reg [PAY_W-1:0] w_data_q;
  wire [BUF_W-1:0] buf_wdata;
  wire [BUF_W-1:0] buf_rdata;
  wire [FB_DREF_W-1:0] buf_rref;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_done_q <= 1'b0;
      m_good_q <= 1'b0;
      m_type_q <= 3'd0;
      m_seq_q <= {FB_MSEQ_W{1'b0}};
      m_hdr_q <= {FH_W{1'b0}};
      m_init_ack_q <= 1'b0;
      m_init_die_q <= 2'd0;
      m_init_credit_q <= 1'b0;
      m_sbe_q <= 1'b0;
      m_pass_q <= 1'b0;
      w_valid_q <= 1'b0;
      w_beat_q <= 1'b0;
      w_seq_q <= {FB_MSEQ_W{1'b0}};
    end else begin
      m_done_q <= done_now;
      m_good_q <= good_now;
      m_type_q <= flit_type;
      m_seq_q <= flit_seq;
      m_hdr_q <= in_hdr_q;
      m_init_ack_q <= fixed_data[LK_INIT_ACK];
      m_init_die_q <= fixed_data[LK_INIT_DIE_LSB+:2];
      m_init_credit_q <= fixed_data[LK_INIT_CREDIT];
      m_sbe_q <= flit_sbe;
      m_pass_q <= pass_now;
      w_valid_q <= in_valid_q & flit_numbered & (flit_beat | ~flit_last | ~flit_multi);
      w_beat_q <= flit_beat;
      w_seq_q <= in_msg_q ? msg_seq_q : flit_seq;
    end
  end

  always @(posedge clk) begin
    w_data_q <= fixed_data;
  end

  // A region without data messages keeps no data tag reference, in the write stage or in the
  // receive buffer. An unread column of the buffer would be a macro that synthesis removes, and
  // the equivalence check could not pair it.
  generate
    if (MULTI_EN != 0) begin : g_w_ref
      reg [FB_DREF_W-1:0] ref_q;

      always @(posedge clk) begin
        ref_q <= in_hdr_q[FH_DREF_LSB+:FB_DREF_W];
      end

      assign buf_wdata = {ref_q, w_data_q};
      assign buf_rref = buf_rdata[PAY_W+:FB_DREF_W];
    end else begin : g_w_no_ref
      assign buf_wdata = w_data_q;
      assign buf_rref = {FB_DREF_W{1'b0}};
    end
  endgenerate

  // WINDOW STATE
  reg [FB_MSEQ_W-1:0] expect_q;  // next message to deliver
  reg [FB_MSEQ_W-1:0] newest_q;  // one past the highest number taken
  reg [FB_MSEQ_W-1:0] walk_q;  // next number to check for a nak
  reg [SLOTS-1:0] held_q;
  reg [2:0] slot_type_q[0:SLOTS-1];

  wire m_numbered = (m_type_q != 3'd0) & (m_type_q != INIT_TYPE);
  wire m_take = up & m_done_q & m_good_q & m_numbered;
  wire [LK_SLOT_W-1:0] m_slot = m_seq_q[LK_SLOT_W-1:0];
  wire [FB_MSEQ_W-1:0] m_offset = m_seq_q - expect_q;
  wire m_in_window = (m_offset < SLOTS[FB_MSEQ_W-1:0]);
  wire m_accept = m_take & ~m_pass_q & m_in_window & ~held_q[m_slot];
  wire m_arrived = m_accept | (m_take & m_pass_q);  // held, or already passed to the slices
  wire m_dup = m_take & ~m_arrived;
  wire [FB_MSEQ_W-1:0] m_ahead = m_seq_q - newest_q;
  wire m_new = m_arrived & (m_ahead < SLOTS[FB_MSEQ_W-1:0]);
  wire m_gap = m_new & (m_ahead != {FB_MSEQ_W{1'b0}});

  // An idle flit names the sender's next new number. Every number from the newest taken up to
  // the one before it is then missing, within the window.
  wire m_idle = up & m_done_q & m_good_q & (m_type_q == 3'd0);
  wire [FB_MSEQ_W-1:0] m_idle_span = m_seq_q - expect_q;
  wire m_idle_gap = m_idle & (m_ahead != {FB_MSEQ_W{1'b0}}) & (m_ahead <= SLOTS[FB_MSEQ_W-1:0]) &
                    (m_idle_span <= SLOTS[FB_MSEQ_W-1:0]);
  wire gap_found = m_gap | m_idle_gap;

  assign peer_ack_valid = up & m_done_q & m_good_q & m_hdr_q[FH_ACKV];
  assign peer_ack = m_hdr_q[FH_ACK_LSB+:FB_MSEQ_W];
  assign peer_held = m_hdr_q[FH_HELD];
  assign peer_nak_valid = up & m_done_q & m_good_q & m_hdr_q[FH_NAKV];
  assign peer_nak = m_hdr_q[FH_NAK_LSB+:FB_MSEQ_W];
  assign peer_nak_slot_early = in_hdr_q[FH_NAK_LSB+:LK_SLOT_W];

  wire [LK_SLOT_W-1:0] w_slot = w_seq_q[LK_SLOT_W-1:0];
  wire w_write = up & w_valid_q & ~held_q[w_slot] & ((w_seq_q - expect_q) < SLOTS[FB_MSEQ_W-1:0]);

  // RECEIVE BUFFER
  wire [BUF_AW-1:0] buf_waddr;
  wire [BUF_AW-1:0] buf_raddr;
  wire buf_re;
  reg rd_beat_q;

  generate
    if (MULTI_EN != 0) begin : g_two_beats
      assign buf_waddr = {w_slot, w_beat_q};
      assign buf_raddr = {expect_q[LK_SLOT_W-1:0], rd_beat_q};
    end else begin : g_one_beat
      assign buf_waddr = w_slot;
      assign buf_raddr = expect_q[LK_SLOT_W-1:0];
    end
  endgenerate

  bl2_ram_1r1w #(
      .DEPTH(SLOTS * FLITS),
      .WIDTH(BUF_W)
  ) u_recv_buf (
      .clk(clk),
      .re(buf_re),
      .raddr(buf_raddr),
      .rdata(buf_rdata),
      .we(w_write),
      .waddr(buf_waddr),
      .wdata(buf_wdata)
  );

  // DELIVERY READ
  wire out_empty;
  reg rd_pending_q;
  reg [2:0] rd_type_q;
  reg rd_beat_out_q;
  reg rd_last_q;

  wire [LK_SLOT_W-1:0] expect_slot = expect_q[LK_SLOT_W-1:0];
  wire expect_multi = (MULTI_EN != 0) && (slot_type_q[expect_slot] == MULTI_TYPE);
  localparam [OUT_CNT_W:0] OUT_LIMIT = OUT_DEPTH[OUT_CNT_W:0];
  wire out_room = (({1'b0, out_count} + {{OUT_CNT_W{1'b0}}, rd_pending_q}) < OUT_LIMIT);
  assign buf_re = up & dlv_en & held_q[expect_slot] & out_room;
  wire rd_last = ~expect_multi | rd_beat_q;
  wire release_slot = buf_re & rd_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat_q <= 1'b0;
      rd_pending_q <= 1'b0;
      rd_type_q <= 3'd0;
      rd_beat_out_q <= 1'b0;
      rd_last_q <= 1'b0;
    end else begin
      rd_pending_q <= buf_re;
      rd_type_q <= slot_type_q[expect_slot];
      rd_beat_out_q <= rd_beat_q;
      rd_last_q <= rd_last;
      if (!up) rd_beat_q <= 1'b0;
      else if (buf_re) rd_beat_q <= ~rd_last;
    end
  end

  // PASS STAGE
  // The next expected message skips the window and goes to the slices from one of two pass slots,
  // in the cycle after its CRC has checked, when nothing older is still on its way out. A free
  // slot loads the payload in every cycle, so the CRC result drives only the valid bits and the
  // window pointer. Two slots let a message pass while the one before it is still being taken.
  reg [1:0] pass0_q;  // beat 0, or the only flit, waits in the slot
  reg [1:0] pass1_q;  // beat 1 waits in the slot
  reg [2:0] pass_type_q[0:1];
  reg [PAY_W-1:0] pass0_data_q[0:1];
  reg [PAY_W-1:0] pass1_data_q[0:1];
  reg pass_wr_q;
  reg pass_rd_q;

  wire [1:0] pass_free = ~(pass0_q | pass1_q);
  wire pass_busy = ~pass_free[pass_rd_q];
  wire pass_in_order = (flit_seq == expect_q) & ~held_q[expect_slot] & ~(m_accept & (m_seq_q == expect_q));
  assign pass_now = up & dlv_en & good_now & flit_numbered & pass_in_order & out_empty & ~rd_pending_q &
                    pass_free[pass_wr_q];
  wire pass_take = dlv_valid & dlv_ready & pass_busy;
  wire pass_head0 = pass0_q[pass_rd_q];
  wire pass_head1 = pass1_q[pass_rd_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass0_q <= 2'b00;
      pass1_q <= 2'b00;
      pass_wr_q <= 1'b0;
      pass_rd_q <= 1'b0;
    end else if (!up) begin
      pass0_q <= 2'b00;
      pass1_q <= 2'b00;
      pass_wr_q <= 1'b0;
      pass_rd_q <= 1'b0;
    end else begin
      if (pass_now) begin
        pass0_q[pass_wr_q] <= 1'b1;
        pass1_q[pass_wr_q] <= in_msg_q;
        pass_wr_q <= ~pass_wr_q;
      end
      if (pass_take) begin
        if (pass_head0) pass0_q[pass_rd_q] <= 1'b0;
        else pass1_q[pass_rd_q] <= 1'b0;
        if (~(pass_head0 & pass_head1)) pass_rd_q <= ~pass_rd_q;
      end
    end
  end

  // The beat mux has a one-hot select of its own, registered from the slots' next state, so that
  // its width does not load the slot state that the delivery valid and the pairing use.
  reg [1:0] pass0_next;
  reg [1:0] pass1_next;
  reg pass_rd_next;
  reg [4:0] data_src_q;  // out queue, slot 0 beat 0, slot 0 beat 1, slot 1 beat 0, slot 1 beat 1
  wire data_src_busy = pass0_next[pass_rd_next] | pass1_next[pass_rd_next];
  wire data_src_head0 = pass0_next[pass_rd_next];

  always @* begin
    pass0_next = pass0_q;
    pass1_next = pass1_q;
    pass_rd_next = pass_rd_q;
    if (pass_now) begin
      pass0_next[pass_wr_q] = 1'b1;
      pass1_next[pass_wr_q] = in_msg_q;
    end
    if (pass_take) begin
      if (pass_head0) pass0_next[pass_rd_q] = 1'b0;
      else pass1_next[pass_rd_q] = 1'b0;
      if (~(pass_head0 & pass_head1)) pass_rd_next = ~pass_rd_q;
    end
    if (!up) begin
      pass0_next = 2'b00;
      pass1_next = 2'b00;
      pass_rd_next = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) data_src_q <= 5'b00001;
    else data_src_q <= {data_src_busy & pass_rd_next & ~data_src_head0, data_src_busy & pass_rd_next & data_src_head0,
                        data_src_busy & ~pass_rd_next & ~data_src_head0, data_src_busy & ~pass_rd_next & data_src_head0,
                        ~data_src_busy};
  end

  integer pass_slot;

  always @(posedge clk) begin
    for (pass_slot = 0; pass_slot < 2; pass_slot = pass_slot + 1) begin
      if (pass_free[pass_slot]) begin
        pass_type_q[pass_slot] <= flit_type;
        pass0_data_q[pass_slot] <= in_msg_q ? w_data_q : fixed_data;
        pass1_data_q[pass_slot] <= fixed_data;
      end
    end
  end

  // OUTPUT QUEUE
  // The queue is emptied while the region is down, and the region does not come up before it is.
  // Region 1 reads its head from a register, because the head's type and beat lead through the
  // link's pairing to the LFC's fill slots.
  wire [OUT_W-1:0] out_head;
  wire out_pop = (dlv_valid & dlv_ready & ~pass_busy) | (~up & ~out_empty);

  bl2_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W),
      .HEAD_REG(OUT_HEAD_REG)
  ) u_out_q (
      .clk(clk),
      .rst_n(rst_n),
      .push(rd_pending_q & up),
      .wdata({buf_rref, rd_type_q, rd_beat_out_q, rd_last_q, buf_rdata[PAY_W-1:0]}),
      .pop(out_pop),
      .rdata(out_head),
      .full(out_full),
      .empty(out_empty),
      .count(out_count)
  );

  assign dlv_valid = (pass_busy | ~out_empty) & dlv_en;
  assign dlv_type = pass_busy ? pass_type_q[pass_rd_q] : out_head[PAY_W+2+:3];
  assign dlv_beat = pass_busy ? ~pass_head0 : out_head[PAY_W+1];
  assign dlv_last = pass_busy ? ~(pass_head0 & pass_head1) : out_head[PAY_W];
  assign dlv_data = ({PAY_W{data_src_q[0]}} & out_head[PAY_W-1:0]) | ({PAY_W{data_src_q[1]}} & pass0_data_q[0]) |
                    ({PAY_W{data_src_q[2]}} & pass1_data_q[0]) | ({PAY_W{data_src_q[3]}} & pass0_data_q[1]) |
                    ({PAY_W{data_src_q[4]}} & pass1_data_q[1]);
  wire [FB_DREF_W-1:0] pass_ref;

  // TAG HITS
  // Each pass slot and each output queue entry keeps, beside its reference, one bit per entry of
  // the link's tag queue that holds the same reference. The bits are formed when either side is
  // written, so the delivery's compare with the oldest tag is an AND-OR of registers per source,
  // and the read slot only selects a result.
  generate
    if (MULTI_EN != 0) begin : g_pass_ref
      localparam integer OUT_PTR_W = (OUT_DEPTH > 1) ? $clog2(OUT_DEPTH) : 1;
      localparam [31:0] OUT_LAST_WORD = OUT_DEPTH - 1;
      localparam [OUT_PTR_W-1:0] OUT_LAST = OUT_LAST_WORD[OUT_PTR_W-1:0];
      reg [FB_DREF_W-1:0] ref_q[0:1];
      reg [TAGS-1:0] pass_hit_q[0:1];
      reg [TAGS-1:0] out_hit_q[0:OUT_DEPTH-1];
      reg [FB_DREF_W-1:0] out_ref_q[0:OUT_DEPTH-1];  // the output queue's references
      reg [OUT_PTR_W-1:0] out_wr_q;  // and its pointers, kept alike
      reg [OUT_DEPTH-1:0] out_rd_hot_q;  // read pointer one-hot
      wire [FB_DREF_W-1:0] w_ref = buf_wdata[PAY_W+:FB_DREF_W];
      wire [FB_DREF_W-1:0] out_ref = buf_rref;
      wire out_do_pop = out_pop & ~out_empty;
      wire out_do_push = rd_pending_q & up & (~out_full | out_do_pop);
      reg [TAGS-1:0] w_hit;
      reg [TAGS-1:0] out_in_hit;
      reg [FB_DREF_W-1:0] tag_next;
      integer ref_slot;
      integer tag;
      integer out_slot;
      integer hit_slot;

      // Hits against the entries as they will stand after this cycle's write
      always @* begin
        for (tag = 0; tag < TAGS; tag = tag + 1) begin
          tag_next = tag_write_hot[tag] ? tag_write_ref : tag_refs[tag*FB_DREF_W+:FB_DREF_W];
          w_hit[tag] = (w_ref == tag_next);
          out_in_hit[tag] = (out_ref == tag_next);
        end
      end

      always @(posedge clk) begin
        for (ref_slot = 0; ref_slot < 2; ref_slot = ref_slot + 1) begin
          if (pass_free[ref_slot]) begin
            ref_q[ref_slot] <= w_ref;
            pass_hit_q[ref_slot] <= w_hit;
          end else begin
            for (tag = 0; tag < TAGS; tag = tag + 1) begin
              if (tag_write_hot[tag]) pass_hit_q[ref_slot][tag] <= (ref_q[ref_slot] == tag_write_ref);
            end
          end
        end
        for (out_slot = 0; out_slot < OUT_DEPTH; out_slot = out_slot + 1) begin
          if (out_do_push && (out_wr_q == out_slot[OUT_PTR_W-1:0])) begin
            out_ref_q[out_slot] <= out_ref;
            out_hit_q[out_slot] <= out_in_hit;
          end else begin
            for (tag = 0; tag < TAGS; tag = tag + 1) begin
              if (tag_write_hot[tag]) out_hit_q[out_slot][tag] <= (out_ref_q[out_slot] == tag_write_ref);
            end
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_wr_q <= {OUT_PTR_W{1'b0}};
          out_rd_hot_q <= {{(OUT_DEPTH - 1) {1'b0}}, 1'b1};
        end else begin
          if (out_do_push) out_wr_q <= (out_wr_q == OUT_LAST) ? {OUT_PTR_W{1'b0}} : out_wr_q + 1'b1;
          if (out_do_pop) out_rd_hot_q <= {out_rd_hot_q[OUT_DEPTH-2:0], out_rd_hot_q[OUT_DEPTH-1]};
        end
      end

      reg [TAGS-1:0] out_head_hits;

      always @* begin
        out_head_hits = {TAGS{1'b0}};
        for (hit_slot = 0; hit_slot < OUT_DEPTH; hit_slot = hit_slot + 1)
          out_head_hits = out_head_hits | ({TAGS{out_rd_hot_q[hit_slot]}} & out_hit_q[hit_slot]);
      end

      wire [1:0] pass_head_hit = {|(pass_hit_q[1] & tag_head), |(pass_hit_q[0] & tag_head)};
      wire out_head_hit = |(out_head_hits & tag_head);

      assign pass_ref = ref_q[pass_rd_q];
      assign dlv_head_hit = pass_busy ? pass_head_hit[pass_rd_q] : out_head_hit;
    end else begin : g_no_pass_ref
      assign pass_ref = {FB_DREF_W{1'b0}};
      assign dlv_head_hit = 1'b0;
    end
  endgenerate

  assign dlv_ref = pass_busy ? pass_ref : out_head[OUT_W-1-:FB_DREF_W];

  assign ack_value = expect_q - 1'b1;
  assign ack_held = up & held_q[expect_slot];

  // NAK QUEUES
  // Fresh naks go ahead of repeats. Each number is sent once from the fresh queue and twice from
  // the repeat queue, and an entry whose message has arrived meanwhile is dropped at the head.
  wire fresh_push;
  wire [FB_MSEQ_W-1:0] fresh_push_seq;
  wire fresh_pop;
  wire [FB_MSEQ_W-1:0] fresh_head;
  wire fresh_full;
  wire fresh_empty;
  wire repeat_push;
  wire [FB_MSEQ_W:0] repeat_push_entry;
  wire repeat_pop;
  wire [FB_MSEQ_W:0] repeat_head;
  wire repeat_full;
  wire repeat_empty;

  bl2_fifo #(
      .DEPTH(NAK_DEPTH),
      .WIDTH(FB_MSEQ_W)
  ) u_fresh_q (
      .clk(clk),
      .rst_n(rst_n),
      .push(fresh_push),
      .wdata(fresh_push_seq),
      .pop(fresh_pop),
      .rdata(fresh_head),
      .full(fresh_full),
      .empty(fresh_empty),
      .count(fresh_count)
  );

  bl2_fifo #(
      .DEPTH(NAK_DEPTH),
      .WIDTH(FB_MSEQ_W + 1)
  ) u_repeat_q (
      .clk(clk),
      .rst_n(rst_n),
      .push(repeat_push),
      .wdata(repeat_push_entry),
      .pop(repeat_pop),
      .rdata(repeat_head),
      .full(repeat_full),
      .empty(repeat_empty),
      .count(repeat_count)
  );

  wire [FB_MSEQ_W-1:0] repeat_seq = repeat_head[FB_MSEQ_W-1:0];
  wire repeat_twice = repeat_head[FB_MSEQ_W];
  wire fresh_missing = ((fresh_head - expect_q) < SLOTS[FB_MSEQ_W-1:0]) &
                       ~held_q[fresh_head[LK_SLOT_W-1:0]];
  wire repeat_missing = ((repeat_seq - expect_q) < SLOTS[FB_MSEQ_W-1:0]) &
                        ~held_q[repeat_seq[LK_SLOT_W-1:0]];
  wire use_fresh = ~fresh_empty;

  assign nak_valid = up & (use_fresh ? fresh_missing : (~repeat_empty & repeat_missing));
  assign nak_seq = use_fresh ? fresh_head : repeat_seq;

  assign fresh_pop = ~fresh_empty & (~up | ~fresh_missing | nak_taken);
  assign repeat_pop = ~repeat_empty & (~up | (~use_fresh & (~repeat_missing | nak_taken)));
  assign repeat_push = up & nak_taken & (use_fresh | repeat_twice) & (~repeat_full | repeat_pop);
  assign repeat_push_entry = {use_fresh, nak_seq};

  // GAP WALK
  // The first missing number of a new gap is queued at once. The walk then steps one number a
  // cycle behind the newest number taken and queues every other number that is still missing.
  wire walk_behind = (walk_q != newest_q);
  wire [LK_SLOT_W-1:0] walk_slot = walk_q[LK_SLOT_W-1:0];
  wire walk_missing = ((walk_q - expect_q) < SLOTS[FB_MSEQ_W-1:0]) & ~held_q[walk_slot];
  wire gap_fast = gap_found & ~walk_behind & ~fresh_full;
  wire walk_push = walk_behind & walk_missing;
  wire walk_step = walk_behind & (~walk_missing | ~fresh_full);

  assign fresh_push = up & (gap_fast | (walk_push & ~fresh_full));
  assign fresh_push_seq = gap_fast ? newest_q : walk_q;

  assign clear_done = fresh_empty & repeat_empty & out_empty & (pass_free == 2'b11);

  // WINDOW REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= {FB_MSEQ_W{1'b0}};
      newest_q <= {FB_MSEQ_W{1'b0}};
      walk_q <= {FB_MSEQ_W{1'b0}};
      held_q <= {SLOTS{1'b0}};
      ack_req <= 1'b0;
    end else if (!up) begin
      expect_q <= {FB_MSEQ_W{1'b0}};
      newest_q <= {FB_MSEQ_W{1'b0}};
      walk_q <= {FB_MSEQ_W{1'b0}};
      held_q <= {SLOTS{1'b0}};
      ack_req <= 1'b0;
    end else begin
      if (release_slot | pass_now) expect_q <= expect_q + 1'b1;
      if (m_new) newest_q <= m_seq_q + 1'b1;
      else if (m_idle_gap) newest_q <= m_seq_q;
      else if (pass_now & (expect_q == newest_q)) newest_q <= expect_q + 1'b1;
      if (gap_fast) walk_q <= newest_q + 1'b1;
      else if (walk_step) walk_q <= walk_q + 1'b1;
      if (m_accept) held_q[m_slot] <= 1'b1;
      if (release_slot) held_q[expect_slot] <= 1'b0;
      ack_req <= (ack_req & ~ack_sent) | m_dup;
    end
  end

  always @(posedge clk) begin
    if (m_accept) slot_type_q[m_slot] <= m_type_q;
  end

  // INIT AND EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
      init_ack <= 1'b0;
      init_die <= 2'd0;
      init_credit <= 1'b0;
      evt_msg_valid <= 1'b0;
      evt_msg_code <= 8'd0;
      evt_msg_seq <= {FB_MSEQ_W{1'b0}};
      evt_corrected <= 1'b0;
    end else begin
      init_seen <= m_done_q & m_good_q & (m_type_q == INIT_TYPE);
      init_ack <= m_init_ack_q;
      init_die <= m_init_die_q;
      init_credit <= m_init_credit_q;
      evt_corrected <= listen & m_sbe_q;
      evt_msg_valid <= listen & m_done_q & (~m_good_q | gap_found | m_dup);
      evt_msg_code <= ~m_good_q ? LK_EVT_BAD : gap_found ? LK_EVT_GAP : LK_EVT_DUP;
      evt_msg_seq <= m_seq_q;
    end
  end

endmodule
