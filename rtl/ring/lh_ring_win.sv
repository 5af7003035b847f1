// Window reader: 512 words per pass through a prefetch FIFO, streamed as 1,024 beats.
`include "lh_assert.svh"

module lh_ring_win
  import lh_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic                          job_valid_i,
    output logic                          job_ready_o,
    input  lh_pass_cmd_t                  job_cmd_i,
    input  logic          [  SampleW-1:0] job_baseline_i,
    input  logic          [  SampleW-1:0] job_check_i,
    input  logic                          job_par_i,
    output logic                          rd_req_o,
    output logic          [      ChW-1:0] rd_ch_o,
    output logic          [RingAddrW-1:0] rd_addr_o,
    input  logic                          rd_gnt_i,
    input  logic          [RingCodeW-1:0] rdata_i       [NumCh],
    output logic                          win_valid_o,
    input  logic                          win_ready_i,
    output lh_win_beat_t                  win_o,
    output logic                          stat_valid_o,
    output lh_pass_stat_t                 stat_o,
    output logic                          cor_o,
    output logic                          unc_o,
    output logic          [      ChW-1:0] unc_ch_o,
    output logic          [RingAddrW-1:0] unc_word_o,
    output logic                          tmr_err_o
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneIdxW = 2;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned StartWords = 2;  // words buffered before a frame is offered
  localparam int unsigned IssueW = $clog2(WinWords);
  localparam int unsigned WinBeatW = $clog2(2 * WinWords);

  typedef struct packed {
    logic sat;
    logic [Lanes-1:0][SampleW-1:0] lane;
  } word_t;

  // word tag carried down the read pipeline
  typedef struct packed {
    logic par;  // parity of the pass id, from the pre-reader
    logic [PassIdW-1:0] id;
    logic last;
    logic signed [SampleW-1:0] baseline;
  } tag_t;

  // check copy of a word: inverted samples and the second baseline
  typedef struct packed {
    logic [Lanes-1:0][SampleW-1:0] lane_n;
    logic signed [SampleW-1:0] baseline;
  } check_t;

  typedef struct packed {
    logic par;
    logic [PassIdW-1:0] id;
    logic last;
    logic [Lanes-1:0][DiffW-1:0] x;
    check_t check;
  } fifo_word_t;

  // check copy of an outgoing beat
  typedef struct packed {
    logic par;
    logic [SampleW-1:0] even_n;
    logic [SampleW-1:0] odd_n;
    logic signed [SampleW-1:0] baseline;
  } beat_check_t;

  // beat at the port with its check copy
  typedef struct packed {
    lh_win_beat_t beat;
    beat_check_t  check;
  } slot_t;

  // read position, triple-voted as one register
  typedef struct packed {
    logic [ChW-1:0] ch;
    logic [RingAddrW-1:0] addr;
    logic [IssueW-1:0] issued;
  } read_t;

  // check copy of the status fields, inverted
  typedef struct packed {
    logic [PassIdW-1:0] id_n;
    logic [SampleW-1:0] baseline_n;
    logic sat_n;
    logic uncorr_n;
  } stat_check_t;

  logic [PassIdW-1:0] id_q;
  logic id_par_q;
  logic [SampleW-1:0] baseline_q;
  logic [SampleW-1:0] check_base_q;
  logic active_q;
  read_t rd, rd_d;
  logic rd_mismatch;
  logic grant;
  logic take;

  logic sent_q, ret_q, code_valid_q, data_valid_q;
  tag_t sent_tag_q, ret_tag_q, code_tag_q, data_tag_q;
  logic [ChW-1:0] sent_ch_q, ret_ch_q, code_ch_q, unc_ch_q;
  logic [RingAddrW-1:0] sent_word_q, ret_word_q, code_word_q, unc_word_q;
  logic [RingCodeW-1:0] code_q;
  word_t dec_word, word_q;
  logic dec_cor, dec_unc;
  logic word_cor_q, word_unc_q;
  logic [SampleW-1:0] sent_check_q, ret_check_q, code_check_q, data_check_q;
  logic [Lanes-1:0][SampleW-1:0] check_lane_n_q;
  logic signed [DiffW-1:0] check_even, check_odd;
  logic check_sat_n_q, check_unc_n_q;  // inverted sat and uncorrectable flags of word_q
  logic beat_mismatch;
  logic mismatch_seen_q;
  logic [WinBeatW-1:0] out_count_q;  // beats of the frame already sent

  logic sat_seen_q, unc_seen_q;
  logic check_sat_seen_n_q, check_unc_seen_n_q;
  logic stat_valid_q;
  lh_pass_stat_t stat_q;
  stat_check_t stat_check_q;
  logic stat_mismatch;

  fifo_word_t push_word, head;
  logic fifo_in_ready, fifo_out_valid, fifo_pop;
  logic [FifoCountW-1:0] fifo_count;
  logic [FifoCountW:0] credit_used;
  logic early_pop;
  logic src_running_q;
  logic src_phase_q;
  logic src_valid;
  logic load;
  slot_t slot_q[2];
  slot_t slot_new;
  logic [1:0] slot_valid_q;
  logic head_q;  // slot shown at the port
  logic fill_q;  // slot loaded next
  beat_check_t out_check;
  logic beat;

  // JOB
  assign take = job_valid_i && job_ready_o;
  assign job_ready_o = !active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_q         <= '0;
      id_par_q     <= 1'b0;
      baseline_q   <= '0;
      check_base_q <= '0;
      active_q     <= 1'b0;
    end else if (flush_i) begin
      active_q <= 1'b0;
    end else if (take) begin
      id_q         <= job_cmd_i.id;
      id_par_q     <= job_par_i;
      baseline_q   <= job_baseline_i;
      check_base_q <= job_check_i;
      active_q     <= 1'b1;
    end else if (grant && (rd.issued == IssueW'(WinWords - 1))) begin
      active_q <= 1'b0;
    end
  end

  // READ POSITION
  // The channel, the word address and the word count are voted, because no check of the stream
  // can see a window read from the wrong place or cut to the wrong length.
  always_comb begin
    rd_d = rd;
    if (take && !flush_i) begin
      rd_d.ch     = job_cmd_i.ch;
      rd_d.addr   = job_cmd_i.t[RingAddrW+LaneIdxW-1:LaneIdxW] - RingAddrW'(PreWords);
      rd_d.issued = '0;
    end else if (grant) begin
      rd_d.addr   = rd.addr + 1'b1;
      rd_d.issued = rd.issued + 1'b1;
    end
  end

  lh_tmr_reg #(
      .Width($bits(read_t)),
      .ResetValue('0)
  ) u_read (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .we_i      (1'b1),
      .wdata_i   (rd_d),
      .q_o       (rd),
      .mismatch_o(rd_mismatch)
  );

  assign tmr_err_o = rd_mismatch;

  // READ ISSUE
  // Count the words in flight against the FIFO so that every read finds room when it lands. A
  // word whose second beat waits behind the head slot still counts, so that the reads are issued
  // in the same cycles as with a single port register.
  assign early_pop = (slot_valid_q == 2'b11) && !src_phase_q;
  assign credit_used = FifoCountW'(sent_q) + FifoCountW'(ret_q) + FifoCountW'(code_valid_q) +
      FifoCountW'(data_valid_q) + (FifoCountW + 1)'(fifo_count) + (FifoCountW + 1)'(early_pop);
  assign rd_req_o = active_q && (credit_used < (FifoCountW + 1)'(FifoDepth)) && !flush_i;
  assign rd_ch_o = rd.ch;
  assign rd_addr_o = rd.addr;
  assign grant = rd_req_o && rd_gnt_i;

  // READ PIPELINE
  // The RAM sees the read in the cycle after the grant and returns the word in the one after.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q         <= 1'b0;
      sent_tag_q     <= '0;
      sent_ch_q      <= '0;
      sent_word_q    <= '0;
      sent_check_q   <= '0;
      ret_q          <= 1'b0;
      code_valid_q   <= 1'b0;
      data_valid_q   <= 1'b0;
      ret_tag_q      <= '0;
      ret_ch_q       <= '0;
      code_ch_q      <= '0;
      unc_ch_q       <= '0;
      ret_word_q     <= '0;
      code_word_q    <= '0;
      unc_word_q     <= '0;
      code_tag_q     <= '0;
      data_tag_q     <= '0;
      code_q         <= '0;
      word_q         <= '0;
      word_cor_q     <= 1'b0;
      word_unc_q     <= 1'b0;
      ret_check_q    <= '0;
      code_check_q   <= '0;
      data_check_q   <= '0;
      check_lane_n_q <= '0;
      check_sat_n_q  <= 1'b1;
      check_unc_n_q  <= 1'b1;
    end else begin
      sent_q       <= grant && !flush_i;
      ret_q        <= sent_q && !flush_i;
      code_valid_q <= ret_q && !flush_i;
      data_valid_q <= code_valid_q && !flush_i;
      if (grant) begin
        sent_ch_q           <= rd.ch;
        sent_word_q         <= rd.addr;
        sent_tag_q.par      <= id_par_q;
        sent_tag_q.id       <= id_q;
        sent_tag_q.last     <= (rd.issued == IssueW'(WinWords - 1));
        sent_tag_q.baseline <= baseline_q;
        sent_check_q        <= check_base_q;
      end
      if (sent_q) begin
        ret_ch_q    <= sent_ch_q;
        ret_word_q  <= sent_word_q;
        ret_tag_q   <= sent_tag_q;
        ret_check_q <= sent_check_q;
      end
      if (ret_q) begin
        code_tag_q   <= ret_tag_q;
        code_ch_q    <= ret_ch_q;
        code_word_q  <= ret_word_q;
        code_check_q <= ret_check_q;
        code_q       <= rdata_i[ret_ch_q];
      end
      if (code_valid_q) begin
        data_tag_q     <= code_tag_q;
        data_check_q   <= code_check_q;
        word_q         <= dec_word;
        check_lane_n_q <= ~dec_word.lane;
        check_sat_n_q  <= ~dec_word.sat;
        check_unc_n_q  <= ~dec_unc;
        unc_ch_q       <= code_ch_q;
        unc_word_q     <= code_word_q;
      end
      word_cor_q <= code_valid_q && dec_cor;
      word_unc_q <= code_valid_q && dec_unc;
    end
  end

  lh_ring_dec u_dec (

      .clk_i(clk_i),

      .rst_ni(rst_ni),
      .code_i(code_q),
      .data_o(dec_word),
      .cor_o (dec_cor),
      .unc_o (dec_unc)
  );

  assign cor_o = word_cor_q;
  assign unc_o = word_unc_q;
  assign unc_ch_o = unc_ch_q;
  assign unc_word_o = unc_word_q;

  // BASELINE SUBTRACTION
  // The check copy of the samples and of the baseline rides with each word, and the second
  // subtraction is made at the output, so that the FIFO and the beat selection are covered.
  always_comb begin
    push_word.par  = data_tag_q.par;
    push_word.id   = data_tag_q.id;
    push_word.last = data_tag_q.last;
    for (int l = 0; l < Lanes; l++) begin
      push_word.x[l] = DiffW'($signed(word_q.lane[l])) - DiffW'($signed(data_tag_q.baseline));
    end
    push_word.check.lane_n   = check_lane_n_q;
    push_word.check.baseline = data_check_q;
  end

  // PASS STATUS
  // The baseline words are the first 128 window words, so the window read alone sets uncorr.
  // The status leaves after the last beat, once every beat has been compared.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_seen_q      <= 1'b0;
      unc_seen_q      <= 1'b0;
      stat_valid_q    <= 1'b0;
      stat_q          <= '0;
      mismatch_seen_q <= 1'b0;
      out_count_q     <= '0;
    end else if (flush_i) begin
      sat_seen_q      <= 1'b0;
      unc_seen_q      <= 1'b0;
      stat_valid_q    <= 1'b0;
      mismatch_seen_q <= 1'b0;
      out_count_q     <= '0;
    end else begin
      stat_valid_q <= beat && win_o.last;
      if (beat) begin
        out_count_q <= win_o.last ? '0 : out_count_q + 1'b1;
        if (win_o.last) begin
          mismatch_seen_q   <= 1'b0;
          stat_q.check_fail <= mismatch_seen_q || beat_mismatch;
        end else begin
          mismatch_seen_q <= mismatch_seen_q || beat_mismatch;
        end
      end
      if (data_valid_q) begin
        if (data_tag_q.last) begin
          sat_seen_q <= 1'b0;
          unc_seen_q <= 1'b0;
          stat_q.id <= data_tag_q.id;
          stat_q.baseline <= data_tag_q.baseline;
          stat_q.sat <= sat_seen_q || word_q.sat;
          stat_q.uncorr <= unc_seen_q || word_unc_q;
        end else begin
          sat_seen_q <= sat_seen_q || word_q.sat;
          unc_seen_q <= unc_seen_q || word_unc_q;
        end
      end
    end
  end

  // STATUS CHECK
  // The sat and uncorr flags are gathered a second time from their own registers, and the id and
  // baseline are taken again from the checked last beat. The copies are inverted, so that
  // synthesis keeps them apart, and compared at the port, so that an upset of a status register
  // at any time before the status leaves fails the pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_sat_seen_n_q <= 1'b1;
      check_unc_seen_n_q <= 1'b1;
      stat_check_q       <= '1;
    end else if (flush_i) begin
      check_sat_seen_n_q <= 1'b1;
      check_unc_seen_n_q <= 1'b1;
    end else begin
      if (data_valid_q) begin
        if (data_tag_q.last) begin
          check_sat_seen_n_q    <= 1'b1;
          check_unc_seen_n_q    <= 1'b1;
          stat_check_q.sat_n    <= check_sat_seen_n_q && check_sat_n_q;
          stat_check_q.uncorr_n <= check_unc_seen_n_q && check_unc_n_q;
        end else begin
          check_sat_seen_n_q <= check_sat_seen_n_q && check_sat_n_q;
          check_unc_seen_n_q <= check_unc_seen_n_q && check_unc_n_q;
        end
      end
      if (beat && win_o.last) begin
        stat_check_q.id_n       <= ~win_o.id;
        stat_check_q.baseline_n <= ~out_check.baseline;
      end
    end
  end

  assign stat_mismatch = (stat_q.id != ~stat_check_q.id_n) ||
      (stat_q.baseline != ~stat_check_q.baseline_n) || (stat_q.sat != ~stat_check_q.sat_n) ||
      (stat_q.uncorr != ~stat_check_q.uncorr_n);

  assign stat_valid_o = stat_valid_q && !flush_i;

  always_comb begin
    stat_o = stat_q;
    stat_o.check_fail = stat_q.check_fail || stat_mismatch;
  end

  // PREFETCH FIFO
  lh_fifo #(
      .Width($bits(fifo_word_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .in_valid_i (data_valid_q),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (push_word),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (head),
      .count_o    (fifo_count)
  );

  // BEATS
  // A frame starts once two words are buffered. The reader then wins its port in every cycle but
  // those of the channel's own writes, well ahead of the one word per two beats. Beats leave
  // through two port slots with their check copies. A slot is loaded whenever one is free, so
  // win_ready_i only moves the head and the FIFO pop never waits for it.
  assign src_valid = fifo_out_valid && (src_running_q || (fifo_count >= FifoCountW'(StartWords)));
  assign load = src_valid && (slot_valid_q != 2'b11) && !flush_i;
  assign fifo_pop = load && src_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_running_q <= 1'b0;
      src_phase_q   <= 1'b0;
      slot_valid_q  <= '0;
      head_q        <= 1'b0;
      fill_q        <= 1'b0;
    end else if (flush_i) begin
      src_running_q <= 1'b0;
      src_phase_q   <= 1'b0;
      slot_valid_q  <= '0;
      head_q        <= 1'b0;
      fill_q        <= 1'b0;
    end else begin
      if (load) begin
        src_phase_q   <= !src_phase_q;
        src_running_q <= !(head.last && src_phase_q);
        fill_q        <= !fill_q;
      end
      if (beat) head_q <= !head_q;
      for (int k = 0; k < 2; k++) begin
        if (load && (fill_q == 1'(k))) slot_valid_q[k] <= 1'b1;
        else if (beat && (head_q == 1'(k))) slot_valid_q[k] <= 1'b0;
      end
    end
  end

  always_comb begin
    slot_new.beat.id = head.id;
    slot_new.beat.last = head.last && src_phase_q;
    slot_new.beat.x_even = src_phase_q ? head.x[2] : head.x[0];
    slot_new.beat.x_odd = src_phase_q ? head.x[3] : head.x[1];
    slot_new.check.par = head.par;
    slot_new.check.even_n = src_phase_q ? head.check.lane_n[2] : head.check.lane_n[0];
    slot_new.check.odd_n = src_phase_q ? head.check.lane_n[3] : head.check.lane_n[1];
    slot_new.check.baseline = head.check.baseline;
  end

  always_ff @(posedge clk_i) begin
    if (load) slot_q[fill_q] <= slot_new;
  end

  assign win_valid_o = slot_valid_q[head_q] && !flush_i;
  assign win_o = slot_q[head_q].beat;
  assign out_check = slot_q[head_q].check;
  assign beat = win_valid_o && win_ready_i;

  // OUTPUT CHECK
  // Every beat is recomputed from its check copy. The id must match the parity taken by the
  // pre-reader and the last flag the beat count, and the last beat also compares the reported
  // baseline with the check copy.
  assign check_even = DiffW'($signed(~out_check.even_n)) - DiffW'(out_check.baseline);
  assign check_odd = DiffW'($signed(~out_check.odd_n)) - DiffW'(out_check.baseline);
  assign beat_mismatch = (win_o.x_even != check_even) || (win_o.x_odd != check_odd) ||
      ((^win_o.id) != out_check.par) ||
      (win_o.last != (out_count_q == WinBeatW'(2 * WinWords - 1))) ||
      (win_o.last && (stat_q.baseline != out_check.baseline));

  `LH_ASSERT(WinFifoRoom, data_valid_q |-> fifo_in_ready, clk_i, rst_ni)
  `LH_ASSERT(WinSlotOrder, (slot_valid_q != '0) |-> slot_valid_q[head_q], clk_i, rst_ni)
  `LH_ASSERT(WinHandshake, (win_valid_o && !win_ready_i) |=> (flush_i || (win_valid_o && $stable
                           (win_o))), clk_i, rst_ni)
  `LH_ASSERT(WinNoGap, (src_running_q && !flush_i) |-> src_valid, clk_i, rst_ni)
  `LH_ASSERT(WinFlushQuiet, flush_i |-> (!rd_req_o && !win_valid_o && !stat_valid_o), clk_i, rst_ni)
  `LH_ASSERT(WinJobKnown, job_valid_i |-> !$isunknown({job_cmd_i, job_par_i}), clk_i, rst_ni)
  `LH_ASSERT(WinChannelInRange, rd_req_o |-> (rd_ch_o < ChW'(NumCh)), clk_i, rst_ni)
  `LH_ASSERT(WinStatOneCycle, stat_valid_o |-> !$past(stat_valid_o), clk_i, rst_ni)
  `LH_ASSERT(WinStatKnown, stat_valid_o |-> !$isunknown(stat_o), clk_i, rst_ni)
  `LH_ASSERT_KNOWN(WinValidKnown, win_valid_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(WinTmrKnown, tmr_err_o, clk_i, rst_ni)
  `LH_COVER(WinStallBeforeFirst, win_valid_o && !win_ready_i && (out_count_q == '0), clk_i, rst_ni)
  `LH_COVER(WinStatCopyMismatch, stat_valid_o && stat_mismatch, clk_i, rst_ni)

endmodule
