// Inverse split of the filtered spectrum into the inverse buffer, read out normalized.
`include "lh_assert.svh"

module lh_fft_isplit
  import lh_pkg::*;
  import lh_fft_arith_pkg::*;
  import lh_cos_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    input  logic                   ybin_valid_i,
    output logic                   ybin_ready_o,
    input  lh_ybin_t               ybin_i,
    output logic                   started_o,     // a fill has taken its first beat
    output logic                   full_o,        // a frame waits for the pipeline input
    input  logic                   read_i,        // start reading the frame out
    output logic signed [FftW-1:0] out_re_o,
    output logic signed [FftW-1:0] out_im_o,
    output lh_fft_tag_t            out_tag_o
);

  localparam int unsigned BeatW = $clog2(NumBins + 1);
  localparam int unsigned AW = YW + 1;  // A and B
  localparam int unsigned ProdW = AW + TwW + 1;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned LoW = AW / 2;  // B parts split as hi 2^LoW + lo, lo unsigned
  localparam int unsigned LoProdW = LoW + 1 + TwW;
  localparam int unsigned CommonHiW = AW + 1 - LoW + TwW;
  localparam int unsigned PartHiW = AW - LoW + TwW;
  localparam int unsigned WideW = 2 * HelpW;
  localparam int unsigned WordW = 2 * ZiW;

  typedef enum logic [1:0] {
    BufFill,
    BufFull,
    BufRead
  } buf_state_e;

  typedef struct packed {
    logic signed [YW-1:0] re;
    logic signed [YW-1:0] im;
  } y_t;

  buf_state_e state_q;

  // PAIRS
  // Bin 0 pairs with bin 1024 and bin 512 with itself. Every other pair gives two outputs, the
  // second one a cycle later from copies, so only bin 512 can meet a pending output and waits.
  logic take;
  logic [BeatW-1:0] beat_q;
  y_t cur;
  y_t held_q;
  logic pending_q;
  y_t pending_a_q, pending_b_q;
  logic [FftLogN-1:0] pending_bin_q;
  logic emit;
  y_t emit_a, emit_b;
  logic [FftLogN-1:0] emit_bin;
  logic signed [ExpW-1:0] zi_exp_q;
  logic [PassIdW-1:0] id_q;
  logic closed_q;  // every beat of the frame taken
  logic beat_last_q;  // beat_q is at the last beat, kept in a flop for the handshake

  logic live_q;  // low in reset and in the first cycle after it

  assign ybin_ready_o = live_q && (state_q == BufFill) && !closed_q && !(pending_q && beat_last_q);
  assign take = ybin_valid_i && ybin_ready_o;
  assign cur = '{re: ybin_i.re, im: ybin_i.im};
  assign started_o = (state_q == BufFill) && (closed_q || beat_q != '0);
  assign full_o = (state_q == BufFull);

  // The pair is selected by flops alone, and only the emit flag waits for the handshake.
  assign emit = pending_q || (take && (beat_last_q || beat_q[0]));

  always_comb begin
    if (pending_q) begin
      emit_a   = pending_a_q;
      emit_b   = pending_b_q;
      emit_bin = pending_bin_q;
    end else if (beat_last_q) begin
      emit_a   = cur;
      emit_b   = cur;
      emit_bin = FftLogN'(FftN / 2);
    end else begin
      emit_a   = held_q;
      emit_b   = cur;
      emit_bin = FftLogN'(beat_q >> 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      beat_q <= '0;
      beat_last_q <= 1'b0;
      closed_q <= 1'b0;
      pending_q <= 1'b0;
      pending_bin_q <= '0;
      zi_exp_q <= '0;
      id_q <= '0;
    end else if (flush_i) begin
      live_q <= 1'b0;
      beat_q <= '0;
      beat_last_q <= 1'b0;
      closed_q <= 1'b0;
      pending_q <= 1'b0;
      pending_bin_q <= '0;
      zi_exp_q <= '0;
      id_q <= '0;
    end else begin
      live_q <= 1'b1;
      pending_q <= 1'b0;
      if (take && beat_last_q) closed_q <= 1'b1;
      if (state_q == BufFull) closed_q <= 1'b0;
      if (take) begin
        beat_q <= beat_last_q ? '0 : beat_q + 1'b1;
        beat_last_q <= (beat_q == BeatW'(NumBins - 2));
        if (beat_q == '0) begin
          zi_exp_q <= ybin_i.exp - ExpW'(1);
          id_q <= ybin_i.id;
        end
        if (beat_q[0] && beat_q != BeatW'(1)) begin
          pending_q <= 1'b1;
          pending_bin_q <= FftLogN'(FftN - 32'(beat_q >> 1));
        end
      end
    end
  end

  // The pair registers load on the beat parity alone and keep the value of the taken beat,
  // since the parity changes only with a take.
  always_ff @(posedge clk_i) begin
    if (!beat_q[0]) held_q <= cur;
    if (beat_q[0]) begin
      pending_a_q <= cur;
      pending_b_q <= held_q;
    end
  end

  `LH_ASSERT(
      YbinOrder,
      take |-> (ybin_i.bin == (beat_q[0] ? BinW'(FftN - 32'(beat_q >> 1)) : BinW'(beat_q >> 1))),
      clk_i, rst_ni)
  `LH_ASSERT(BeatLast, beat_last_q == (beat_q == BeatW'(NumBins - 1)), clk_i, rst_ni)
  `LH_ASSERT(YbinOneEmit, !(pending_q && take && beat_q[0]), clk_i, rst_ni)
  `LH_ASSERT(YbinLast, take |-> (ybin_i.last == (beat_q == BeatW'(NumBins - 1))), clk_i, rst_ni)
  `LH_ASSERT(YbinFrameId, (take && beat_q != '0) |-> (ybin_i.id == id_q), clk_i, rst_ni)

  // ARITHMETIC
  // A = Ya + conj(Yb), B = Ya - conj(Yb), Q = B conj(W), Zi = A + j Q
  logic emit0_q, emit1_q, emit2_q, emit3_q, emit4_q;
  y_t emit_a0_q, emit_b0_q;
  logic [FftLogN-1:0] bin0_q, bin1_q, bin2_q, bin3_q, bin4_q;
  logic signed [AW-1:0] a1_re_q, a1_im_q, b_re_q, b_im_q, a2_re_q, a2_im_q, a3_re_q, a3_im_q;
  logic signed [AW:0] b_sum_q;
  logic signed [TwW-1:0] cos_w, sin_w;
  logic signed [TwW-1:0] cos_q, cos_plus_sin_q, cos_minus_sin_q;
  logic signed [CommonHiW-1:0] common_hi_q;
  logic signed [PartHiW-1:0] re_part_hi_q, im_part_hi_q;
  logic signed [LoProdW-1:0] common_lo_q, re_part_lo_q, im_part_lo_q;
  logic signed [ProdW-1:0] common, re_part, im_part;
  logic signed [SumW-1:0] q_re_sum, q_im_sum;
  logic signed [ZiW-1:0] q_re_q, q_im_q, zi_re_q, zi_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit0_q <= 1'b0;
      emit1_q <= 1'b0;
      emit2_q <= 1'b0;
      emit3_q <= 1'b0;
      emit4_q <= 1'b0;
    end else if (flush_i) begin
      emit0_q <= 1'b0;
      emit1_q <= 1'b0;
      emit2_q <= 1'b0;
      emit3_q <= 1'b0;
      emit4_q <= 1'b0;
    end else begin
      emit0_q <= emit;
      emit1_q <= emit0_q;
      emit2_q <= emit1_q;
      emit3_q <= emit2_q;
      emit4_q <= emit3_q;
    end
  end

  // Q = B (c + j s) from three products: c (Bre + Bim), Bim (c + s) and Bre (c - s). Each is
  // registered as two partial products of the upper and lower half of B.
  // The pair and its bin are registered before the table lookup, because the input handshake
  // selects them.
  assign cos_w = tw_cos(11'(bin0_q));
  assign sin_w = tw_sin(11'(bin0_q));
  assign common = (ProdW'(common_hi_q) <<< LoW) + ProdW'(common_lo_q);
  assign re_part = (ProdW'(re_part_hi_q) <<< LoW) + ProdW'(re_part_lo_q);
  assign im_part = (ProdW'(im_part_hi_q) <<< LoW) + ProdW'(im_part_lo_q);
  assign q_re_sum = SumW'(common) - SumW'(re_part);
  assign q_im_sum = SumW'(common) - SumW'(im_part);

  always_ff @(posedge clk_i) begin
    bin0_q <= emit_bin;
    emit_a0_q <= emit_a;
    emit_b0_q <= emit_b;

    bin1_q <= bin0_q;
    a1_re_q <= AW'(emit_a0_q.re) + AW'(emit_b0_q.re);
    a1_im_q <= AW'(emit_a0_q.im) - AW'(emit_b0_q.im);
    b_re_q <= AW'(emit_a0_q.re) - AW'(emit_b0_q.re);
    b_im_q <= AW'(emit_a0_q.im) + AW'(emit_b0_q.im);
    b_sum_q <= (AW + 1)'(emit_a0_q.re) - (AW + 1)'(emit_b0_q.re) + (AW + 1)'(emit_a0_q.im) +
        (AW + 1)'(emit_b0_q.im);
    cos_q <= cos_w;
    cos_plus_sin_q <= cos_w + sin_w;
    cos_minus_sin_q <= cos_w - sin_w;

    bin2_q <= bin1_q;
    a2_re_q <= a1_re_q;
    a2_im_q <= a1_im_q;
    common_hi_q <= $signed(b_sum_q[AW:LoW]) * cos_q;
    common_lo_q <= $signed({1'b0, b_sum_q[LoW-1:0]}) * cos_q;
    re_part_hi_q <= $signed(b_im_q[AW-1:LoW]) * cos_plus_sin_q;
    re_part_lo_q <= $signed({1'b0, b_im_q[LoW-1:0]}) * cos_plus_sin_q;
    im_part_hi_q <= $signed(b_re_q[AW-1:LoW]) * cos_minus_sin_q;
    im_part_lo_q <= $signed({1'b0, b_re_q[LoW-1:0]}) * cos_minus_sin_q;

    bin3_q <= bin2_q;
    a3_re_q <= a2_re_q;
    a3_im_q <= a2_im_q;
    q_re_q <= ZiW'(rhe_tw(WideW'(q_re_sum)));
    q_im_q <= ZiW'(rhe_tw(WideW'(q_im_sum)));

    bin4_q <= bin3_q;
    zi_re_q <= ZiW'(a3_re_q) - q_im_q;
    zi_im_q <= ZiW'(a3_im_q) + q_re_q;
  end

  // BUFFER
  logic [FftLogN:0] written_q;
  logic [HelpW-1:0] peak_q;
  logic signed [ShiftW-1:0] shift_q;
  logic [FftLogN-1:0] rd_addr_q;
  logic rd_en;
  logic [WordW-1:0] rd_word;
  logic fill_done;
  logic [HelpW-1:0] zi_peak;
  logic [PassIdW-1:0] rd_id_q;
  logic signed [ExpW-1:0] rd_exp_q;

  assign zi_peak   = q_mag(HelpW'(zi_re_q)) | q_mag(HelpW'(zi_im_q));
  assign fill_done = emit4_q && (written_q == (FftLogN + 1)'(FftN - 1));

  lh_ram_2p #(
      .Depth(FftN),
      .Width(WordW)
  ) u_buf (
      .clk_i(clk_i),
      .wr_en_i(emit4_q),
      .wr_addr_i(bin4_q),
      .wr_data_i({zi_re_q, zi_im_q}),
      .rd_en_i(rd_en),
      .rd_addr_i(rd_addr_q),
      .rd_data_o(rd_word)
  );

  assign rd_en = (state_q == BufRead);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BufFill;
      written_q <= '0;
      peak_q <= '0;
      shift_q <= '0;
      rd_addr_q <= '0;
      rd_id_q <= '0;
      rd_exp_q <= '0;
    end else if (flush_i) begin
      state_q <= BufFill;
      written_q <= '0;
      peak_q <= '0;
      shift_q <= '0;
      rd_addr_q <= '0;
      rd_id_q <= '0;
      rd_exp_q <= '0;
    end else begin
      if (emit4_q) begin
        written_q <= fill_done ? '0 : written_q + 1'b1;
        peak_q <= ((written_q == '0) ? '0 : peak_q) | zi_peak;
      end
      unique case (state_q)
        BufFill: begin
          if (fill_done) state_q <= BufFull;
        end
        BufFull: begin
          shift_q  <= norm_shift(peak_q);
          rd_id_q  <= id_q;
          rd_exp_q <= zi_exp_q + ExpW'(norm_shift(peak_q));
          if (read_i) begin
            state_q   <= BufRead;
            rd_addr_q <= '0;
          end
        end
        default: begin
          rd_addr_q <= rd_addr_q + 1'b1;
          if (rd_addr_q == FftLogN'(FftN - 1)) state_q <= BufFill;
        end
      endcase
    end
  end

  // READ OUT
  // Real and imaginary parts are swapped on the way into the pipeline. The buffer output is
  // registered before the shift, because the macro's clock-to-output delay takes about half the
  // cycle.
  logic rd_valid_q, word_valid_q;
  logic [FftLogN-1:0] rd_idx_q, word_idx_q;
  logic [WordW-1:0] word_q;
  logic signed [FftW-1:0] out_re_q, out_im_q;
  lh_fft_tag_t out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q   <= 1'b0;
      rd_idx_q     <= '0;
      word_valid_q <= 1'b0;
      word_idx_q   <= '0;
      out_tag_q    <= '0;
    end else if (flush_i) begin
      rd_valid_q   <= 1'b0;
      rd_idx_q     <= '0;
      word_valid_q <= 1'b0;
      word_idx_q   <= '0;
      out_tag_q    <= '0;
    end else begin
      rd_valid_q <= rd_en;
      rd_idx_q <= rd_addr_q;
      word_valid_q <= rd_valid_q;
      word_idx_q <= rd_idx_q;
      out_tag_q <= '{
          valid: word_valid_q,
          inv: 1'b1,
          id: rd_id_q,
          idx: word_idx_q,
          exp: rd_exp_q
      };
    end
  end

  always_ff @(posedge clk_i) begin
    word_q   <= rd_word;
    out_re_q <= norm_apply(HelpW'($signed(word_q[ZiW-1:0])), shift_q);
    out_im_q <= norm_apply(HelpW'($signed(word_q[WordW-1:ZiW])), shift_q);
  end

  assign out_re_o  = out_re_q;
  assign out_im_o  = out_im_q;
  assign out_tag_o = out_tag_q;

  `LH_ASSERT(IsplitNoWriteWhileBusy, emit4_q |-> (state_q == BufFill), clk_i, rst_ni)

endmodule
