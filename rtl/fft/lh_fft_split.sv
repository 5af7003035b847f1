// Reorder buffers and real split of forward frames, delivered in bin pair order.
`include "lh_assert.svh"

module lh_fft_split
  import lh_pkg::*;
  import lh_fft_arith_pkg::*;
  import lh_cos_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   flush_i,
    input  logic signed [FftW-1:0] wr_re_i,       // forward pipeline output
    input  logic signed [FftW-1:0] wr_im_i,
    input  lh_fft_tag_t            wr_tag_i,
    output logic                   xbin_valid_o,
    input  logic                   xbin_ready_i,
    output lh_xbin_t               xbin_o,
    output logic                   written_o,     // a frame is complete in its buffer
    output logic                   release_o      // the split has read its whole buffer
);

  localparam int unsigned BankDepth = FftN / 2;
  localparam int unsigned BinAddrW = FftLogN - 1;
  localparam int unsigned BankAddrW = FftLogN;  // buffer select above the bin address
  localparam int unsigned WordW = 2 * FftW + ExpW;
  localparam int unsigned Slots = NumBins;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned PairW = FftLogN;
  localparam int unsigned FifoDepth = 9;  // two above the pipeline depth, for full rate
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned PipeDepth = 7;  // issue to FIFO push
  localparam int unsigned AlignMax = 31;
  localparam int unsigned FW = FftW + 1;  // Fe and Fo
  localparam int unsigned ProdW = FW + TwW + 1;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned LoW = FW / 2;  // Fo parts split as hi 2^LoW + lo, lo unsigned
  localparam int unsigned LoProdW = LoW + 1 + TwW;
  localparam int unsigned CommonHiW = FW + 1 - LoW + TwW;
  localparam int unsigned PartHiW = FW - LoW + TwW;
  localparam int unsigned WideW = 2 * HelpW;

  typedef struct packed {
    logic signed [FftW-1:0] re;
    logic signed [FftW-1:0] im;
    logic signed [ExpW-1:0] exp;
  } bin_word_t;

  typedef struct packed {
    logic valid;
    logic buffer;
    logic [BinW-1:0] bin;
    logic last;
  } out_slot_t;

  typedef struct packed {
    logic valid;
    logic buffer;
    logic even;
    logic [BinW-1:0] bin;
    logic last;
  } slot_t;

  // WRITE SIDE
  logic [FftLogN-1:0] wr_bin;
  logic wr_bank1;
  bin_word_t wr_word;
  logic signed [ExpW-1:0] max_exp_q;
  logic signed [ExpW-1:0] frame_max;
  logic frame_done;
  logic wr_valid;
  logic wr_buffer_q;  // buffer the forward frame in flight writes
  logic [1:0] full_q;  // buffer holds a frame the split has not finished
  logic signed [ExpW-1:0] buffer_exp_q[2];
  logic [PassIdW-1:0] buffer_id_q[2];

  assign wr_valid = wr_tag_i.valid && !wr_tag_i.inv;

  assign wr_bin = bitrev10(wr_tag_i.idx);
  assign wr_bank1 = wr_bin[FftLogN-1];
  assign wr_word = '{re: wr_re_i, im: wr_im_i, exp: wr_tag_i.exp};
  assign frame_max = (wr_tag_i.idx == '0 || wr_tag_i.exp > max_exp_q) ? wr_tag_i.exp : max_exp_q;
  assign frame_done = wr_valid && (wr_tag_i.idx == FftLogN'(FftN - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_exp_q <= '0;
    end else if (flush_i) begin
      max_exp_q <= '0;
    end else if (wr_valid) begin
      max_exp_q <= frame_max;
    end
  end

  // SLOT ISSUE
  logic rd_buffer_q;
  logic active;
  logic [SlotW-1:0] slot_q;
  logic issue;
  logic [FifoCountW-1:0] fifo_count;
  logic [$clog2(PipeDepth+1)-1:0] inflight_q;
  logic push;
  slot_t issue_slot;
  logic [PairW-1:0] issue_pair;
  logic split_done;

  assign active = full_q[rd_buffer_q];
  assign issue = active && (32'(fifo_count) + 32'(inflight_q) < FifoDepth);
  assign issue_pair = PairW'(slot_q >> 1);
  assign issue_slot.valid = issue;
  assign issue_slot.buffer = rd_buffer_q;
  assign issue_slot.even = !slot_q[0];
  assign issue_slot.bin = slot_q[0] ? BinW'(FftN - 32'(issue_pair)) : BinW'(issue_pair);
  assign issue_slot.last = (slot_q == SlotW'(Slots - 1));
  assign split_done = issue && issue_slot.last;

  // Frames fill the two buffers in turn and the split empties them in the same order. The
  // input admits a forward frame only while a buffer is free, so a write never meets a
  // frame the split has not read, however long the filter holds the bins back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_buffer_q <= 1'b0;
      rd_buffer_q <= 1'b0;
      full_q <= '0;
      buffer_exp_q <= '{default: '0};
      buffer_id_q <= '{default: '0};
      slot_q <= '0;
      inflight_q <= '0;
    end else if (flush_i) begin
      wr_buffer_q <= 1'b0;
      rd_buffer_q <= 1'b0;
      full_q <= '0;
      buffer_exp_q <= '{default: '0};
      buffer_id_q <= '{default: '0};
      slot_q <= '0;
      inflight_q <= '0;
    end else begin
      if (frame_done) begin
        wr_buffer_q <= !wr_buffer_q;
        buffer_exp_q[wr_buffer_q] <= frame_max;
        buffer_id_q[wr_buffer_q] <= wr_tag_i.id;
      end
      if (issue) slot_q <= issue_slot.last ? '0 : slot_q + 1'b1;
      if (split_done) rd_buffer_q <= !rd_buffer_q;
      for (int b = 0; b < 2; b++) begin
        if (frame_done && wr_buffer_q == 1'(b)) full_q[b] <= 1'b1;
        else if (split_done && rd_buffer_q == 1'(b)) full_q[b] <= 1'b0;
      end
      inflight_q <= inflight_q + issue - push;
    end
  end

  assign written_o = frame_done;
  assign release_o = split_done;

  // BANKS
  // Bank 0 holds bins 0 to 511 and bank 1 bins 512 to 1023 of both buffers, so the two bins of
  // a pair are always in different banks and one cycle reads both.
  logic rd0_en, rd1_en;
  logic [BankAddrW-1:0] rd0_addr, rd1_addr;
  bin_word_t rd0_word, rd1_word;

  assign rd0_en   = issue && issue_slot.even && (issue_pair < PairW'(BankDepth));
  assign rd1_en   = issue && issue_slot.even && (issue_pair != '0);
  assign rd0_addr = {rd_buffer_q, issue_pair[BinAddrW-1:0]};
  assign rd1_addr = {rd_buffer_q, BinAddrW'(PairW'(BankDepth) - issue_pair)};

  lh_ram_2p #(
      .Depth(2 * BankDepth),
      .Width(WordW)
  ) u_bank0 (
      .clk_i(clk_i),
      .wr_en_i(wr_valid && !wr_bank1),
      .wr_addr_i({wr_buffer_q, wr_bin[BinAddrW-1:0]}),
      .wr_data_i(wr_word),
      .rd_en_i(rd0_en),
      .rd_addr_i(rd0_addr),
      .rd_data_o(rd0_word)
  );

  lh_ram_2p #(
      .Depth(2 * BankDepth),
      .Width(WordW)
  ) u_bank1 (
      .clk_i(clk_i),
      .wr_en_i(wr_valid && wr_bank1),
      .wr_addr_i({wr_buffer_q, wr_bin[BinAddrW-1:0]}),
      .wr_data_i(wr_word),
      .rd_en_i(rd1_en),
      .rd_addr_i(rd1_addr),
      .rd_data_o(rd1_word)
  );

  // READ DATA
  // The bank outputs are registered before the alignment, because the macros' clock-to-output
  // delay takes about half the cycle.
  slot_t s1_q, sr_q, s2_q;
  logic [PairW-1:0] s1_pair_q;
  bin_word_t k_word_q, m_word_q;

  always_ff @(posedge clk_i) begin
    k_word_q <= (s1_pair_q == PairW'(BankDepth)) ? rd1_word : rd0_word;
    m_word_q <= (s1_pair_q == '0) ? rd0_word : rd1_word;
  end

  // ALIGN
  logic signed [ExpW-1:0] align_exp;
  out_slot_t s3_q, s4_q, s5_q, s6_q;
  logic signed [FftW-1:0] zk_re_q, zk_im_q, zm_re_q, zm_im_q;

  function automatic logic signed [FftW-1:0] align(input logic signed [FftW-1:0] v,
                                                   input logic signed [ExpW-1:0] e);
    logic signed [ExpW:0] diff;
    logic [4:0] sh;
    diff = (ExpW + 1)'(align_exp) - (ExpW + 1)'(e);
    sh   = (diff > (ExpW + 1)'(AlignMax)) ? 5'(AlignMax) : diff[4:0];
    return FftW'(rhe_var(HelpW'(v), sh));
  endfunction

  assign align_exp = buffer_exp_q[sr_q.buffer];

  always_ff @(posedge clk_i) begin
    if (sr_q.valid && sr_q.even) begin
      zk_re_q <= align(k_word_q.re, k_word_q.exp);
      zk_im_q <= align(k_word_q.im, k_word_q.exp);
      zm_re_q <= align(m_word_q.re, m_word_q.exp);
      zm_im_q <= align(m_word_q.im, m_word_q.exp);
    end
  end

  // SUM AND DIFFERENCE
  logic signed [FftW-1:0] a_re, a_im, b_re, b_im;
  logic signed [FW-1:0] fe_re_q, fe_im_q, fo_re_q, fo_im_q;
  logic signed [FW:0] fo_sum_q;
  logic signed [TwW-1:0] cos_r_q, sin_r_q;
  logic signed [TwW-1:0] cos_q, cos_plus_sin_q, cos_minus_sin_q;

  assign a_re = s2_q.even ? zk_re_q : zm_re_q;
  assign a_im = s2_q.even ? zk_im_q : zm_im_q;
  assign b_re = s2_q.even ? zm_re_q : zk_re_q;
  assign b_im = s2_q.even ? zm_im_q : zk_im_q;

  // The table is read a stage ahead of its sums, from the bin of the read data stage.
  always_ff @(posedge clk_i) begin
    cos_r_q <= tw_cos(11'(sr_q.bin));
    sin_r_q <= tw_sin(11'(sr_q.bin));
  end

  always_ff @(posedge clk_i) begin
    fe_re_q <= FW'(a_re) + FW'(b_re);
    fe_im_q <= FW'(a_im) - FW'(b_im);
    fo_re_q <= FW'(a_re) - FW'(b_re);
    fo_im_q <= FW'(a_im) + FW'(b_im);
    fo_sum_q <= (FW + 1)'(a_re) - (FW + 1)'(b_re) + (FW + 1)'(a_im) + (FW + 1)'(b_im);
    cos_q <= cos_r_q;
    cos_plus_sin_q <= cos_r_q + sin_r_q;
    cos_minus_sin_q <= cos_r_q - sin_r_q;
  end

  // TWIDDLE
  // P = Fo (c - j s) from three products, each registered as two partial products, as in the
  // pipeline twiddle.
  logic signed [CommonHiW-1:0] common_hi_q;
  logic signed [PartHiW-1:0] re_part_hi_q, im_part_hi_q;
  logic signed [LoProdW-1:0] common_lo_q, re_part_lo_q, im_part_lo_q;
  logic signed [ProdW-1:0] common, re_part, im_part;
  logic signed [SumW-1:0] p_re_sum, p_im_sum;
  logic signed [FW-1:0] fe4_re_q, fe4_im_q, fe5_re_q, fe5_im_q;
  logic signed [XW-1:0] p_re_q, p_im_q;
  logic signed [XW-1:0] x_re_q, x_im_q;

  assign common   = (ProdW'(common_hi_q) <<< LoW) + ProdW'(common_lo_q);
  assign re_part  = (ProdW'(re_part_hi_q) <<< LoW) + ProdW'(re_part_lo_q);
  assign im_part  = (ProdW'(im_part_hi_q) <<< LoW) + ProdW'(im_part_lo_q);
  assign p_re_sum = SumW'(common) - SumW'(re_part);
  assign p_im_sum = SumW'(common) - SumW'(im_part);

  always_ff @(posedge clk_i) begin
    common_hi_q <= $signed(fo_sum_q[FW:LoW]) * cos_q;
    common_lo_q <= $signed({1'b0, fo_sum_q[LoW-1:0]}) * cos_q;
    re_part_hi_q <= $signed(fo_im_q[FW-1:LoW]) * cos_minus_sin_q;
    re_part_lo_q <= $signed({1'b0, fo_im_q[LoW-1:0]}) * cos_minus_sin_q;
    im_part_hi_q <= $signed(fo_re_q[FW-1:LoW]) * cos_plus_sin_q;
    im_part_lo_q <= $signed({1'b0, fo_re_q[LoW-1:0]}) * cos_plus_sin_q;
    fe4_re_q <= fe_re_q;
    fe4_im_q <= fe_im_q;
    p_re_q <= XW'(rhe_tw(WideW'(p_re_sum)));
    p_im_q <= XW'(rhe_tw(WideW'(p_im_sum)));
    fe5_re_q <= fe4_re_q;
    fe5_im_q <= fe4_im_q;
    x_re_q <= XW'(fe5_re_q) + p_im_q;
    x_im_q <= XW'(fe5_im_q) - p_re_q;
  end

  // SLOT PIPE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s1_pair_q <= '0;
      sr_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
      s5_q <= '0;
      s6_q <= '0;
    end else if (flush_i) begin
      s1_q <= '0;
      s1_pair_q <= '0;
      sr_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
      s5_q <= '0;
      s6_q <= '0;
    end else begin
      s1_q <= issue_slot;
      s1_pair_q <= issue_pair;
      sr_q <= s1_q;
      s2_q <= sr_q;
      s3_q <= '{valid: s2_q.valid, buffer: s2_q.buffer, bin: s2_q.bin, last: s2_q.last};
      s4_q <= s3_q;
      s5_q <= s4_q;
      s6_q <= s5_q;
    end
  end

  // OUTPUT FIFO
  lh_xbin_t push_bin;
  logic fifo_in_ready;

  assign push = s6_q.valid;
  assign push_bin = '{
          id: buffer_id_q[s6_q.buffer],
          last: s6_q.last,
          bin: s6_q.bin,
          re: x_re_q,
          im: x_im_q,
          exp: buffer_exp_q[s6_q.buffer] - ExpW'(1)
      };

  lh_fifo #(
      .Width($bits(lh_xbin_t)),
      .Depth(FifoDepth)
  ) u_out_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(flush_i),
      .in_valid_i(push),
      .in_ready_o(fifo_in_ready),
      .in_data_i(push_bin),
      .out_valid_o(xbin_valid_o),
      .out_ready_i(xbin_ready_i),
      .out_data_o(xbin_o),
      .count_o(fifo_count)
  );

  `LH_ASSERT(SplitFifoRoom, push |-> fifo_in_ready, clk_i, rst_ni)
  `LH_ASSERT(SplitInflight, 32'(inflight_q) <= PipeDepth, clk_i, rst_ni)
  // Second line of defence behind the admission rule of the input
  `LH_ASSERT(ReorderReleased, wr_valid |-> !full_q[wr_buffer_q], clk_i, rst_ni)
  `LH_ASSERT(XbinHold, (xbin_valid_o && !xbin_ready_i) |=> (flush_i || (xbin_valid_o && $stable
                       (xbin_o))), clk_i, rst_ni)

endmodule
