// Record formatter: one descriptor becomes an event or overflow record with its CRC-32.
`include "lh_assert.svh"

module lh_out_fmt
  import lh_pkg::*;
#(
    parameter lh_variant_e Variant = VariantC
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        rec_valid_i,
    output logic                        rec_ready_o,
    input  lh_rec_hdr_t                 rec_hdr_i,
    input  lh_ch_result_t               rec_ch_i       [NumCh],
    input  lh_raw_sel_t                 raw_sel_i,
    output logic                        raw_req_valid_o,
    input  logic                        raw_req_ready_i,
    output logic            [SidxW-1:0] raw_req_t_o,
    input  logic                        raw_valid_i,
    output logic                        raw_ready_o,
    input  lh_raw_beat_t                raw_i,
    input  lh_raw_trailer_t             raw_trailer_i,
    output logic                        word_valid_o,
    input  logic                        word_ready_i,
    output logic            [     31:0] word_data_o,
    output logic                        word_last_o,
    output logic                        word_overflow_o,
    output logic                        idle_o
);

  localparam int unsigned WordIdxW = $clog2(RecRawWords);
  localparam int unsigned LenW = 16;
  localparam int unsigned RawBeats = NumCh * RawWordsPerCh;
  localparam int unsigned LastRawWord = RecEventWords - 1 + RawBeats - 1;  // 12,340
  localparam int unsigned CountW = $clog2(NumCh + 1);

  typedef enum logic [2:0] {
    FmtIdle,
    FmtBody,
    FmtRaw,
    FmtTrailer,
    FmtCrc
  } fmt_state_e;

  fmt_state_e state_q;
  logic [WordIdxW-1:0] word_q;
  logic [31:0] crc_q;
  logic [31:0] crc_next;
  logic [31:0] crc_base;
  logic [31:0] raw_crc_delta;
  logic raw_word0;
  lh_rec_hdr_t hdr_q;
  lh_ch_result_t ch_q[NumCh];
  logic [NumCh-1:0] qualify_q;
  logic [3:0] min_ch_q;
  logic raw_allowed_q;
  logic fresh_q;
  logic raw_selected;
  logic req_valid_q;
  lh_raw_trailer_t trailer_q;

  logic is_overflow;
  logic [WordIdxW-1:0] last_body;
  logic [WordIdxW-1:0] ch_word;
  logic [ChW-1:0] ch_index;
  lh_ch_result_t ch_sel;
  logic [7:0] event_flags;
  logic [31:0] body_word;
  logic [31:0] trailer_word;
  logic [31:0] data;
  logic start;
  logic push;

  logic [NumCh-1:0] qualify;
  logic raw_allowed;
  logic [CountW-1:0] qualify_count;

  assign is_overflow = (hdr_q.rtype == RecOverflow);
  assign last_body   = is_overflow ? WordIdxW'(RecOverflowWords - 2) : WordIdxW'(RecEventWords - 2);

  // RAW SELECTION
  // The compares use the descriptor and the RAW registers of the cycle the record is taken. Their
  // results are registered with MIN_CH, and the count and its compare follow from those flops.
  always_comb begin
    for (int c = 0; c < NumCh; c++) begin
      qualify[c] = raw_sel_i.ch_mask[c] && !rec_ch_i[c].flags[ChFlagNoCoef] &&
          !rec_ch_i[c].flags[ChFlagCheckFail] && !rec_ch_i[c].flags[ChFlagOverrun] &&
          !rec_ch_i[c].flags[ChFlagDisabled] && ($signed(rec_ch_i[c].amp) >=
          $signed(raw_sel_i.amp_min)) && (rec_ch_i[c].chi2 <= raw_sel_i.chi2_max);
    end
  end

  assign raw_allowed = (Variant == VariantR) && (rec_hdr_i.rtype == RecEvent) &&
      raw_sel_i.enable && !(raw_sel_i.no_pileup && rec_hdr_i.flags[EvFlagPileup]);

  always_comb begin
    qualify_count = '0;
    for (int c = 0; c < NumCh; c++) begin
      qualify_count = qualify_count + CountW'(qualify_q[c]);
    end
  end

  assign raw_selected = raw_allowed_q && (CountW'(min_ch_q) <= qualify_count);

  // CHANNEL SELECT
  assign ch_word = word_q - WordIdxW'(RecHdrWords);
  assign ch_index = ch_word[ChW+1:2];
  assign ch_sel = ch_q[ch_index];

  // Beyond word 52 the channel select is not used.
  logic unused_ch_word;
  assign unused_ch_word = ^ch_word[WordIdxW-1:ChW+2];

  // BODY WORD
  always_comb begin
    event_flags = '0;
    event_flags[EvFlagPileup] = hdr_q.flags[EvFlagPileup];
    event_flags[EvFlagRetry] = hdr_q.flags[EvFlagRetry];
  end

  always_comb begin
    body_word = '0;
    case (word_q)
      WordIdxW'(0): begin
        body_word[31:28] = hdr_q.rtype;
        if (is_overflow) begin
          body_word[23:16] = hdr_q.flags;
          body_word[LenW-1:0] = LenW'(RecOverflowWords);
        end else begin
          body_word[27:24] = hdr_q.cls;
          body_word[23:16] = event_flags;
          body_word[LenW-1:0] = LenW'(RecEventWords);
        end
      end
      WordIdxW'(1): body_word = hdr_q.seq;
      WordIdxW'(2): body_word = hdr_q.ts[31:0];
      WordIdxW'(3): begin
        body_word[15:0] = hdr_q.ts[TsW-1:32];
        if (!is_overflow) begin
          body_word[27:16] = hdr_q.fired;
        end
      end
      WordIdxW'(4): body_word = hdr_q.t;
      default: begin
        if (is_overflow) begin
          body_word = hdr_q.run_index;
        end else begin
          case (ch_word[1:0])
            2'd0: body_word = ch_sel.amp;
            2'd1: body_word = ch_sel.chi2;
            2'd2: body_word = {ch_sel.delay, 16'(ch_sel.baseline)};
            default: body_word[7:0] = ch_sel.flags;
          endcase
        end
      end
    endcase
  end

  assign trailer_word = {4'b0, trailer_q.unc, 4'b0, trailer_q.ovr};

  always_comb begin
    case (state_q)
      FmtRaw: data = raw_i.data;
      FmtTrailer: data = trailer_word;
      default: data = body_word;
    endcase
  end

  lh_crc32 #(
      .DataW(32)
  ) u_crc (
      .crc_i (crc_q),
      .data_i(data),
      .crc_o (crc_base)
  );

  // RAW BITS OF WORD 0
  // Word 0 is formed with EVENT_FLAGS bit 1 clear and LEN 54, and the difference to a record with
  // raw windows enters the CRC as a constant. The CRC is linear, so this gives the same value and
  // keeps the channel count and the MIN_CH compare off the CRC path.
  localparam logic [31:0] RawDelta = (32'(1) << (16 + EvFlagRaw)) |
      32'(RecEventWords ^ RecRawWords);

  lh_crc32 #(
      .DataW(32)
  ) u_crc_raw (
      .crc_i ('0),
      .data_i(RawDelta),
      .crc_o (raw_crc_delta)
  );

  assign raw_word0 = (state_q == FmtBody) && (word_q == '0) && raw_selected;
  assign crc_next = raw_word0 ? (crc_base ^ raw_crc_delta) : crc_base;

  // HANDSHAKES
  assign word_valid_o = (state_q == FmtRaw) ? raw_valid_i : (state_q != FmtIdle);
  assign word_data_o = (state_q == FmtCrc) ? ~crc_q : (raw_word0 ? (data ^ RawDelta) : data);
  assign word_last_o = (state_q == FmtCrc);
  assign word_overflow_o = is_overflow;
  assign raw_ready_o = (state_q == FmtRaw) && word_ready_i;
  assign push = word_valid_o && word_ready_i;
  assign rec_ready_o = rst_ni && ((state_q == FmtIdle) || (state_q == FmtCrc && word_ready_i));
  assign start = rec_valid_i && rec_ready_o;
  assign idle_o = (state_q == FmtIdle);

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FmtIdle;
      word_q  <= '0;
      crc_q   <= '1;
    end else if (start) begin
      state_q <= FmtBody;
      word_q  <= '0;
      crc_q   <= '1;
    end else if (push) begin
      if (state_q == FmtCrc) begin
        state_q <= FmtIdle;
      end else begin
        crc_q  <= crc_next;
        word_q <= word_q + 1'b1;
        if (state_q == FmtBody && word_q == last_body) begin
          state_q <= raw_selected ? FmtRaw : FmtCrc;
        end
        if (state_q == FmtRaw && word_q == WordIdxW'(LastRawWord)) begin
          state_q <= FmtTrailer;
        end
        if (state_q == FmtTrailer) begin
          state_q <= FmtCrc;
        end
      end
    end
  end

  // DESCRIPTOR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_q <= '0;
      qualify_q <= '0;
      min_ch_q <= '0;
      raw_allowed_q <= 1'b0;
    end else if (start) begin
      hdr_q <= rec_hdr_i;
      qualify_q <= qualify;
      min_ch_q <= raw_sel_i.min_ch;
      raw_allowed_q <= raw_allowed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      ch_q <= rec_ch_i;
    end
  end

  // RAW READOUT
  // The request rises in the second cycle after the take, so the ring can read ahead while words
  // 0 to 52 go out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
      req_valid_q <= 1'b0;
    end else begin
      fresh_q <= start;
      if (fresh_q) begin
        req_valid_q <= raw_selected;
      end else if (raw_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign raw_req_valid_o = req_valid_q;
  assign raw_req_t_o = hdr_q.t;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trailer_q <= '0;
    end else if (state_q == FmtRaw && push && raw_i.last) begin
      trailer_q <= raw_trailer_i;
    end
  end

  // ASSERTIONS
  `LH_ASSERT(RecTypeLegal, start |-> (rec_hdr_i.rtype inside {RecEvent, RecOverflow}), clk_i,
             rst_ni)
  `LH_ASSERT(RecHdrStable, (rec_valid_i && !rec_ready_o) |=> (rec_valid_i && $stable(rec_hdr_i)),
             clk_i, rst_ni)
  `LH_ASSERT_HANDSHAKE(WordHandshake, word_valid_o, word_ready_i, {word_data_o, word_last_o},
                       clk_i, rst_ni)
  `LH_ASSERT_HANDSHAKE(RawReqHandshake, raw_req_valid_o, raw_req_ready_i, raw_req_t_o, clk_i,
                       rst_ni)
  `LH_ASSERT(WordIndexRange, word_q <= WordIdxW'(RecRawWords - 1), clk_i, rst_ni)
  `LH_ASSERT(RawLastOnFinalBeat,
             (state_q == FmtRaw && push) |-> (raw_i.last == (word_q == WordIdxW'(LastRawWord))),
             clk_i, rst_ni)
  `LH_ASSERT(OneRequestAtATime, fresh_q |-> !req_valid_q, clk_i, rst_ni)
  `LH_ASSERT(RawOnlySelected, raw_selected |-> !is_overflow, clk_i, rst_ni)
  if (Variant == VariantC) begin : g_no_raw
    `LH_ASSERT(RawNoneInC, !raw_req_valid_o && !raw_ready_o, clk_i, rst_ni)
  end

endmodule
