// Unit testbench of the optimal filter against the expected values written by prep.py.
`include "lh_assert.svh"

module tb_of;
  import lh_pkg::*;
  import lh_of_pkg::*;

  localparam int unsigned MaxPasses = 64;
  localparam int unsigned StoreWords = NumCh * ChSetStride;
  localparam int unsigned TimeoutCycles = 400000;
  localparam int unsigned ResetPass = 2;  // the mid-traffic reset hits this pass's product

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;

  always #5 clk = !clk;

  // DUT
  logic pass_valid;
  lh_pass_cmd_t pass;
  logic [DelayW11-1:0] delay_min, delay_max;
  logic xbin_valid, xbin_ready;
  lh_xbin_t xbin;
  logic ybin_valid, ybin_ready;
  lh_ybin_t ybin;
  logic ysmp_valid;
  lh_ysmp_t ysmp;
  logic fchk_valid;
  lh_fft_chk_t fchk;
  logic cs_req, cs_gnt, cs_rvalid, cs_rerr;
  lh_cs_addr_t cs_addr;
  lh_cs_rtag_t cs_rtag;
  logic [PayloadW-1:0] cs_rdata;
  logic res_valid;
  lh_of_result_t res;

  lh_of dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .flush_i(flush),
      .pass_valid_i(pass_valid),
      .pass_i(pass),
      .delay_min_i(delay_min),
      .delay_max_i(delay_max),
      .xbin_valid_i(xbin_valid),
      .xbin_ready_o(xbin_ready),
      .xbin_i(xbin),
      .ybin_valid_o(ybin_valid),
      .ybin_ready_i(ybin_ready),
      .ybin_o(ybin),
      .ysmp_valid_i(ysmp_valid),
      .ysmp_i(ysmp),
      .fchk_valid_i(fchk_valid),
      .fchk_i(fchk),
      .cs_req_o(cs_req),
      .cs_addr_o(cs_addr),
      .cs_gnt_i(cs_gnt),
      .cs_rvalid_i(cs_rvalid),
      .cs_rdata_i(cs_rdata),
      .cs_rerr_i(cs_rerr),
      .cs_rtag_i(cs_rtag),
      .res_valid_o(res_valid),
      .res_o(res)
  );

  // RESULT ARITHMETIC ALONE
  logic arith_valid, arith_ready;
  lh_of_refined_t arith_in;
  logic arith_res_valid;
  lh_of_result_t arith_res;

  // The vectors are held until their result, so the form without an operand copy can take them.
  lh_of_result #(
      .HoldOperands(1'b0)
  ) u_arith (
      .clk_i(clk),
      .rst_ni(rst_n),
      .flush_i(1'b0),
      .refined_valid_i(arith_valid),
      .refined_ready_o(arith_ready),
      .refined_i(arith_in),
      .res_valid_o(arith_res_valid),
      .res_o(arith_res)
  );

  // TEST DATA
  int num_passes;
  int run_passes;  // passes of the current run, the first ones of the file
  int pass_id[MaxPasses];
  int pass_ch[MaxPasses];
  int pass_min[MaxPasses];
  int pass_max[MaxPasses];
  int pass_fwd[MaxPasses];
  int pass_inv[MaxPasses];
  int x_bin[MaxPasses][NumBins], x_re[MaxPasses][NumBins], x_im[MaxPasses][NumBins];
  int x_exp[MaxPasses][NumBins];
  int y_idx[MaxPasses][FftN], y_even[MaxPasses][FftN], y_odd[MaxPasses][FftN];
  int y_exp[MaxPasses][FftN];
  int e_bin[MaxPasses][NumBins], e_re[MaxPasses][NumBins], e_im[MaxPasses][NumBins];
  int e_exp[MaxPasses][NumBins];
  int r_id[MaxPasses], r_peak[MaxPasses], r_nocoef[MaxPasses], r_check[MaxPasses];
  longint r_amp[MaxPasses], r_chi2[MaxPasses];
  logic [PayloadW-1:0] store_data[StoreWords];
  logic store_err[StoreWords];

  task automatic load_files();
    int fd, n, a, b, c, d;
    longint la, lb;
    logic [PayloadW-1:0] payload;

    fd = $fopen("of_store.txt", "r");
    if (fd == 0) $fatal(1, "of_store.txt missing");
    for (int i = 0; i < StoreWords; i++) begin
      store_data[i] = '0;
      store_err[i]  = 1'b0;
    end
    while ($fscanf(
        fd, "%d %h %d", a, payload, b
    ) == 3) begin
      store_data[a] = payload;
      store_err[a]  = b[0];
    end
    $fclose(fd);

    fd = $fopen("of_passes.txt", "r");
    if (fd == 0) $fatal(1, "of_passes.txt missing");
    n = $fscanf(fd, "%d", num_passes);
    if (num_passes > MaxPasses) $fatal(1, "too many passes");
    for (int p = 0; p < num_passes; p++) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d %d",
          pass_id[p],
          pass_ch[p],
          pass_min[p],
          pass_max[p],
          pass_fwd[p],
          pass_inv[p]
      );
      if (n != 6) $fatal(1, "of_passes.txt short");
    end
    $fclose(fd);

    fd = $fopen("of_xbin.txt", "r");
    for (int p = 0; p < num_passes; p++) begin
      for (int k = 0; k < NumBins; k++) begin
        n = $fscanf(fd, "%d %d %d %d", x_bin[p][k], x_re[p][k], x_im[p][k], x_exp[p][k]);
        if (n != 4) $fatal(1, "of_xbin.txt short");
      end
    end
    $fclose(fd);

    fd = $fopen("of_ysmp.txt", "r");
    for (int p = 0; p < num_passes; p++) begin
      for (int i = 0; i < FftN; i++) begin
        n = $fscanf(fd, "%d %d %d %d", y_idx[p][i], y_even[p][i], y_odd[p][i], y_exp[p][i]);
        if (n != 4) $fatal(1, "of_ysmp.txt short");
      end
    end
    $fclose(fd);

    fd = $fopen("of_ybin_exp.txt", "r");
    for (int p = 0; p < num_passes; p++) begin
      for (int k = 0; k < NumBins; k++) begin
        n = $fscanf(fd, "%d %d %d %d", e_bin[p][k], e_re[p][k], e_im[p][k], e_exp[p][k]);
        if (n != 4) $fatal(1, "of_ybin_exp.txt short");
      end
    end
    $fclose(fd);

    fd = $fopen("of_res_exp.txt", "r");
    for (int p = 0; p < num_passes; p++) begin
      n = $fscanf(fd, "%d %d %d %d %d %d", r_id[p], la, lb, r_peak[p], r_nocoef[p], r_check[p]);
      if (n != 6) $fatal(1, "of_res_exp.txt short");
      r_amp[p]  = la;
      r_chi2[p] = lb;
    end
    $fclose(fd);
  endtask

  // PROGRESS
  int errors = 0;
  int passes_issued;
  int ybin_frames;
  int ybin_beats;
  int results;
  int max_in_flight;
  int ybin_frame_done[MaxPasses];
  longint cycle = 0;

  // traffic knobs of the running phase
  int grant_percent;
  int ready_percent;
  int xvalid_percent;
  int ygap_percent;
  int blackout_per_mille;
  int ysmp_delay_min;
  int ysmp_delay_max;
  bit checking;  // off while traffic is cut by the reset

  always @(posedge clk) cycle <= cycle + 1;

  // STORE MODEL
  // Grants come in random bursts, and the data returns exactly CsRdLatency cycles later with
  // the set and word that were asked for and the parity of the stored payload. A planned upset
  // can flip one bit of one returned word after its parity is formed.
  localparam int unsigned ReturnFlipBit = 7;

  logic allow_q;
  int blackout_q;
  logic [CsRdLatency-1:0] pipe_valid_q;
  int pipe_addr_q[CsRdLatency];
  lh_cs_addr_t pipe_asked_q[CsRdLatency];
  logic [CsRdLatency-1:0] pipe_flip_q;
  int flip_return_addr = -1;  // store address whose next read returns flipped
  int return_flipped = 0;
  logic [PayloadW-1:0] returned_payload;

  assign cs_gnt = cs_req && allow_q;
  assign cs_rvalid = pipe_valid_q[CsRdLatency-1];
  assign returned_payload = store_data[pipe_addr_q[CsRdLatency-1]];
  assign cs_rdata = !cs_rvalid ? 'x : pipe_flip_q[CsRdLatency-1] ?
      returned_payload ^ (PayloadW'(1) << ReturnFlipBit) : returned_payload;
  assign cs_rerr = cs_rvalid ? store_err[pipe_addr_q[CsRdLatency-1]] : 1'b0;
  assign cs_rtag.set = cs_rvalid ? pipe_asked_q[CsRdLatency-1].set : 'x;
  assign cs_rtag.word = cs_rvalid ? pipe_asked_q[CsRdLatency-1].word : 'x;
  assign cs_rtag.par = cs_rvalid ? ^returned_payload : 1'bx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allow_q <= 1'b0;
      blackout_q <= 0;
      pipe_valid_q <= '0;
      pipe_flip_q <= '0;
    end else begin
      if (blackout_q > 0) begin
        blackout_q <= blackout_q - 1;
        allow_q <= 1'b0;
      end else if ($urandom_range(999) < blackout_per_mille) begin
        blackout_q <= $urandom_range(40, 5);
        allow_q <= 1'b0;
      end else begin
        allow_q <= $urandom_range(99) < grant_percent;
      end
      pipe_valid_q    <= {pipe_valid_q[CsRdLatency-2:0], cs_gnt};
      pipe_addr_q[0]  <= int'(cs_addr.set) * ChSetStride + int'(cs_addr.word);
      pipe_asked_q[0] <= cs_addr;
      pipe_flip_q     <= {pipe_flip_q[CsRdLatency-2:0], 1'b0};
      for (int i = 1; i < CsRdLatency; i++) begin
        pipe_addr_q[i]  <= pipe_addr_q[i-1];
        pipe_asked_q[i] <= pipe_asked_q[i-1];
      end
      if (cs_gnt && flip_return_addr == int'(cs_addr.set) * ChSetStride + int'(cs_addr.word)) begin
        pipe_flip_q[0]   <= 1'b1;
        flip_return_addr <= -1;
        return_flipped++;
      end
      if (cs_gnt) begin
        if (cs_addr.set >= SetIdW'(NumCh) || cs_addr.word == '0 ||
            cs_addr.word > SetWordW'(WordNorm)) begin
          $display("ERROR: illegal store read set %0d word %0d", cs_addr.set, cs_addr.word);
          errors++;
        end
      end
    end
  end

  // a flush withdraws a request that was not granted
  `LH_ASSERT(TbCsStable, (cs_req && !cs_gnt) |=> (flush || (cs_req && $stable(cs_addr))), clk,
             rst_n)

  // YBIN SINK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ybin_ready <= 1'b0;
    end else begin
      ybin_ready <= $urandom_range(99) < ready_percent;
    end
  end

  // beats are checked in order against the expected stream
  always @(posedge clk) begin
    if (rst_n && ybin_valid && ybin_ready) begin
      int p, k;
      p = ybin_frames;
      k = ybin_beats;
      if (!checking || (p < run_passes && upset_group[p] >= 0) || p == misalign_pass) begin
      end else if (p >= run_passes) begin
        $display("ERROR: ybin beat beyond the last pass");
        errors++;
      end else if (ybin.id != PassIdW'(pass_id[p]) || ybin.bin != BinW'(e_bin[p][k]) ||
                   int'(ybin.re) != e_re[p][k] || int'(ybin.im) != e_im[p][k] ||
                   int'(ybin.exp) != e_exp[p][k] || ybin.last != (k == NumBins - 1)) begin
        if (errors < 20) begin
          $display("ERROR: pass %0d ybin %0d got id %0d bin %0d (%0d, %0d) exp %0d last %0d", p, k,
                   ybin.id, ybin.bin, ybin.re, ybin.im, ybin.exp, ybin.last);
          $display("       expected id %0d bin %0d (%0d, %0d) exp %0d", pass_id[p], e_bin[p][k],
                   e_re[p][k], e_im[p][k], e_exp[p][k]);
        end
        errors++;
      end
      if (k == NumBins - 1) begin
        ybin_frame_done[p] = 1;
        ybin_frames++;
        ybin_beats = 0;
      end else begin
        ybin_beats++;
      end
    end
  end

  // RESULT MONITOR
  always @(posedge clk) begin
    if (rst_n && res_valid && res.check_fail) begin
      $display(
          "  checks: linear %0d neighbours %0d runs %0d peaks %0d buffer parity %0d product %0d verdict %0d %0d",
          dut.u_check.linear_fail_q, dut.u_check.neighbour_fail_q, dut.u_check.runs_differ,
          dut.side_q.mismatch, dut.refined.perr, dut.refined.ctx.fail, dut.u_check.chk.fwd_fail,
          dut.u_check.chk.inv_fail);
    end
  end

  always @(posedge clk) begin
    if (rst_n && checking && res_valid) begin
      int p;
      p = results;
      if (p >= run_passes) begin
        $display("ERROR: result beyond the last pass");
        errors++;
      end else if (upset_group[p] >= 0) begin
        $display("upset pass %2d: %s, id %0d check_fail %0d", p, UpsetName[upset_group[p]], res.id,
                 res.check_fail);
        upsets_seen++;
        if (!upset_done[p]) begin
          $display("ERROR: the upset of pass %0d was never applied", p);
          errors++;
        end else if (res.id != PassIdW'(r_id[p]) || !res.check_fail) begin
          $display("ERROR: upset pass %0d (%s) not caught", p, UpsetName[upset_group[p]]);
          errors++;
        end else begin
          upsets_caught++;
        end
      end else begin
        $display("pass %2d: id %0d amp %0d chi2 %0d peak %0d no_coef %0d check_fail %0d", p,
                 res.id, res.amp, res.chi2, res.peak, res.no_coef, res.check_fail);
        if (res.id != PassIdW'(r_id[p]) || longint'(res.amp) != r_amp[p] ||
            longint'(res.chi2) != r_chi2[p] || int'(res.peak) != r_peak[p] ||
            res.no_coef != r_nocoef[p][0] || res.check_fail != r_check[p][0]) begin
          $display("ERROR: pass %0d expected id %0d amp %0d chi2 %0d peak %0d no_coef %0d %s %0d",
                   p, r_id[p], r_amp[p], r_chi2[p], r_peak[p], r_nocoef[p], "check_fail",
                   r_check[p]);
          errors++;
        end
      end
      results++;
    end
  end

  // THROUGHPUT
  // Cycles from the first to the last accepted bin of every frame, and from the last inverse
  // output to the result.
  longint frame_start;
  longint frame_span_max;
  longint frame_span_min;
  longint ysmp_last_cycle;
  longint result_latency_max;
  longint arith_start;
  longint arith_max;
  longint refine_start;
  longint refine_max;
  logic   x_first_q;
  logic   refined_valid_q;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      x_first_q <= 1'b1;
    end else if (xbin_valid && xbin_ready) begin
      x_first_q <= xbin.last;
      if (x_first_q) frame_start = cycle;
      if (xbin.last) begin
        if (cycle - frame_start > frame_span_max) frame_span_max = cycle - frame_start;
        if (cycle - frame_start < frame_span_min) frame_span_min = cycle - frame_start;
      end
    end
    if (rst_n && ysmp_valid && ysmp.last) ysmp_last_cycle = cycle;
    // the refinement ends where its sums are held for the result arithmetic and the checks
    if (rst_n && dut.refined_valid && !refined_valid_q) begin
      arith_start = cycle;
      if (cycle - refine_start > refine_max) refine_max = cycle - refine_start;
    end
    refined_valid_q <= rst_n && dut.refined_valid;
    if (rst_n && dut.queued_valid && dut.queued_ready) refine_start = cycle;
    if (rst_n && res_valid && cycle - arith_start > arith_max) arith_max = cycle - arith_start;
    if (rst_n && res_valid && cycle - ysmp_last_cycle > result_latency_max) begin
      result_latency_max = cycle - ysmp_last_cycle;
    end
  end

  // QUIET IN RESET
  // Checked from the second cycle of a reset, because at power-up the flops take their reset
  // only at the first rising edge.
  logic rst_low_q = 1'b0;

  always @(posedge clk) begin
    rst_low_q <= !rst_n;
    if (!rst_n && rst_low_q && (xbin_ready || ybin_valid || cs_req || res_valid)) begin
      $display("ERROR: an output is active in reset");
      errors++;
    end
  end

  // QUIET IN FLUSH
  // The unit registers flush_i, so it is flushed from the cycle after flush_i rises to the cycle
  // after it falls. The outputs are quiet in those cycles, and the reads granted before them
  // return inside them.
  int flush_returns;
  logic unit_flush_q = 1'b0;

  always @(posedge clk) begin
    unit_flush_q <= rst_n && flush;
    if (rst_n && unit_flush_q && (xbin_ready || ybin_valid || cs_req || res_valid)) begin
      $display("ERROR: an output is active in a flush");
      errors++;
    end
    if (rst_n && unit_flush_q && cs_rvalid) flush_returns++;
  end

  // COVER POINTS
  // Situations the stress run must reach, counted from inside the design.
  int cover_buffer_wait;
  int cover_peak_waits;
  int cover_coef_wait;
  int cover_credit_wait;
  int cover_overlap;

  always @(posedge clk) begin
    if (rst_n) begin
      if (xbin_valid && dut.u_product.first_q && dut.u_product.hdr_state_q == 2'd2 &&
          dut.u_product.busy_q[dut.u_product.wr_buf_q]) begin
        cover_buffer_wait++;
      end
      if (dut.u_peak_queue.count_q != 0 && dut.u_refine.state_q != 2'd0) cover_peak_waits++;
      if (xbin_valid && !dut.u_product.first_q && !dut.coef_valid) cover_coef_wait++;
      if (xbin_valid && !dut.u_product.credit_q) cover_credit_wait++;
      if (dut.cb_we && dut.rd_req) cover_overlap++;
    end
  end

  // TRANSFORM VERDICTS
  // One per pass in pass order, within 40 cycles of the pass's last inverse output.
  localparam int unsigned VerdictLag = 39;
  longint verdict_due[$];
  int verdict_pass[$];

  always @(negedge clk) begin
    fchk_valid = 1'b0;
    if (rst_n && verdict_due.size() != 0 && cycle >= verdict_due[0]) begin
      int p;
      p = verdict_pass.pop_front();
      void'(verdict_due.pop_front());
      fchk_valid = 1'b1;
      fchk.id = PassIdW'(pass_id[p]);
      fchk.fwd_fail = pass_fwd[p][0];
      fchk.inv_fail = pass_inv[p][0];
    end
  end

  // UPSETS
  // One register bit of a chosen group is inverted for a chosen pass, by hierarchical name, at
  // a falling edge, so the next rising edge sees the upset value.
  localparam int NumUpsets = 39;
  localparam int FirstFetchUpset = 26;
  localparam int NumFetchUpsets = 8;
  localparam int NumRoundUpsets = NumUpsets - NumFetchUpsets;
  localparam int FetchStep = 300;  // read step of the fetch upsets, 0b100101100
  localparam string UpsetName[NumUpsets] = '{
      "coefficient prefetch buffer",
      "X operand, pipeline copy",
      "X operand, check copy",
      "H operand, pipeline copy",
      "H operand, check copy",
      "product, pipeline copy",
      "Re Yp bit 10 in bin 37",
      "Re Yc bit 17 in bin 37",
      "Y output buffer",
      "SUMX accumulator",
      "SUMX accumulator copy",
      "frame context NORM_M",
      "check buffer word",
      "peak search output",
      "second peak search output",
      "peak queue entry",
      "refinement S(nc)",
      "refinement S(nc - 1)",
      "refinement neighbour copy",
      "refinement phase of nc",
      "refinement read data of nc - 1",
      "result arithmetic amplitude",
      "first result register",
      "second result CHI2",
      "refinement S(nc - 2)",
      "refinement S(nc + 2)",
      "coefficient channel of the pass",
      "coefficient read step",
      "prefetch buffer read pointer",
      "prefetch buffer word number",
      "store read data",
      "returned word count",
      "returned channel copy",
      "prefetch buffer write pointer",
      "product valid of stage 3, check copy",
      "product bin of stage 3, check copy",
      "refinement bin count",
      "refinement neighbour valid",
      "refinement valid of stage 4"
  };
  int upset_group[MaxPasses];
  bit upset_done[MaxPasses];
  int upsets_seen;
  int upsets_caught;
  int upsets_next;
  int rounds_next;
  int misalign_pass = -1;  // pass whose read step loses words
  bit misalign_done;

  // groups in the shared rounds, which skip the fetch groups
  function automatic int round_group(input int i);
    return (i < FirstFetchUpset) ? i : i + NumFetchUpsets;
  endfunction

  function automatic int msb_of(input logic [SumxW-1:0] value);
    int position;
    position = 0;
    for (int i = 0; i < SumxW; i++) if (value[i]) position = i;
    return position;
  endfunction

  // a pass is a target if its result is clean, unclamped and well above zero
  function automatic bit upset_target(input int p);
    return r_check[p] == 0 && r_nocoef[p] == 0 && r_amp[p] >= 1000 && r_amp[p] < 2147483647 &&
        r_chi2[p] > 0 && r_chi2[p] < 64'd4294967295;
  endfunction

  task automatic apply_upset(input int p);
    logic [PassIdW-1:0] id;
    bit consuming;
    bit fetching;
    id = PassIdW'(pass_id[p]);
    consuming = dut.u_product.hdr_state_q == 2'd2 && !dut.u_product.first_q &&
        dut.u_product.ctx_q[dut.u_product.wr_buf_q].id == id && dut.coef_valid &&
        dut.u_product.m1_q.bin > BinW'(100) && dut.u_product.m1_q.id == id;
    fetching = dut.u_fetch.order_valid && dut.u_fetch.order_id == id;
    unique case (upset_group[p])
      0, 28, 29, 33: begin
        if (consuming) begin
          if (upset_group[p] == 0) begin
            dut.u_fetch.u_prefetch.mem_q[dut.u_fetch.u_prefetch.rd_ptr_q][3] =
                !dut.u_fetch.u_prefetch.mem_q[dut.u_fetch.u_prefetch.rd_ptr_q][3];
          end else if (upset_group[p] == 28) begin
            // The buffer's own pointer assertion would fire on purpose, until the next reset.
            $assertoff;
            dut.u_fetch.u_prefetch.rd_ptr_q[0] = !dut.u_fetch.u_prefetch.rd_ptr_q[0];
          end else if (upset_group[p] == 29) begin
            dut.u_fetch.u_prefetch.mem_q[dut.u_fetch.u_prefetch.rd_ptr_q][PayloadW] =
                !dut.u_fetch.u_prefetch.mem_q[dut.u_fetch.u_prefetch.rd_ptr_q][PayloadW];
          end else begin
            $assertoff;
            dut.u_fetch.u_prefetch.wr_ptr_q[0] = !dut.u_fetch.u_prefetch.wr_ptr_q[0];
          end
          upset_done[p] = 1'b1;
        end
      end
      26, 27: begin
        if (fetching && dut.u_fetch.step_q == BinW'(FetchStep)) begin
          if (upset_group[p] == 26) dut.u_fetch.channel_q[id][0] = !dut.u_fetch.channel_q[id][0];
          else dut.u_fetch.step_q[2] = !dut.u_fetch.step_q[2];
          upset_done[p] = 1'b1;
        end
      end
      30: begin
        if (fetching && dut.u_fetch.step_q == BinW'(2)) begin
          flip_return_addr = pass_ch[p] * ChSetStride + FetchStep;
          upset_done[p] = 1'b1;
        end
      end
      34, 35: begin
        if (dut.u_product.v3_q && dut.u_product.m3_q.id == id &&
            dut.u_product.m3_q.bin == BinW'(37)) begin
          if (upset_group[p] == 34) begin
            dut.u_product.check_valid_q[2] = !dut.u_product.check_valid_q[2];
          end else begin
            dut.u_product.mc3_q.bin[2] = !dut.u_product.mc3_q.bin[2];
          end
          upset_done[p] = 1'b1;
        end
      end
      36, 37, 38: begin
        if (dut.u_refine.ctx_q.id == id && dut.u_refine.state_q == 3'd2 &&
            dut.u_refine.bin_q == BinW'(100)) begin
          if (upset_group[p] == 36) dut.u_refine.bin_q[2] = !dut.u_refine.bin_q[2];
          if (upset_group[p] == 37) dut.u_refine.dup_valid_q[3] = !dut.u_refine.dup_valid_q[3];
          if (upset_group[p] == 38) dut.u_refine.v4_q = !dut.u_refine.v4_q;
          upset_done[p] = 1'b1;
        end
      end
      31: begin
        if (fetching && dut.u_fetch.ret_step_q == BinW'(FetchStep)) begin
          dut.u_fetch.ret_step_q[2] = !dut.u_fetch.ret_step_q[2];
          upset_done[p] = 1'b1;
        end
      end
      // The copy is flipped while it waits behind an older pass, because the FIFO's own
      // assertion holds its head stable.
      32: begin
        if (passes_issued == p + 1 && dut.u_fetch.u_ret_channel.count_q >= 2) begin
          dut.u_fetch.u_ret_channel.mem_q[dut.u_fetch.u_ret_channel.wr_ptr_q-1'b1][0] =
              !dut.u_fetch.u_ret_channel.mem_q[dut.u_fetch.u_ret_channel.wr_ptr_q-1'b1][0];
          upset_done[p] = 1'b1;
        end
      end
      1, 2, 3, 4: begin
        if (dut.u_product.v1_q && dut.u_product.m1_q.id == id &&
            dut.u_product.m1_q.bin == BinW'(37)) begin
          if (upset_group[p] == 1) dut.u_product.x_re_q[18] = !dut.u_product.x_re_q[18];
          if (upset_group[p] == 2) dut.u_product.xc_im_q[18] = !dut.u_product.xc_im_q[18];
          if (upset_group[p] == 3) dut.u_product.h_re_q[14] = !dut.u_product.h_re_q[14];
          if (upset_group[p] == 4) dut.u_product.hc_re_q[14] = !dut.u_product.hc_re_q[14];
          upset_done[p] = 1'b1;
        end
      end
      5: begin
        if (dut.u_product.v2_q && dut.u_product.m2_q.id == id &&
            dut.u_product.m2_q.bin == BinW'(37)) begin
          dut.u_product.pr_rr_q[30] = !dut.u_product.pr_rr_q[30];
          upset_done[p] = 1'b1;
        end
      end
      6, 7: begin
        if (dut.u_product.v4_q && dut.u_product.m4_q.id == id &&
            dut.u_product.m4_q.bin == BinW'(37)) begin
          if (upset_group[p] == 6) dut.u_product.yp_re_q[10] = !dut.u_product.yp_re_q[10];
          else dut.u_product.yc_re_q[17] = !dut.u_product.yc_re_q[17];
          upset_done[p] = 1'b1;
        end
      end
      8: begin
        if (ybin_valid && ybin.id == id && ybin.bin == BinW'(300)) begin
          dut.u_product.u_out.mem_q[dut.u_product.u_out.rd_ptr_q][41] =
              !dut.u_product.u_out.mem_q[dut.u_product.u_out.rd_ptr_q][41];
          upset_done[p] = 1'b1;
        end
      end
      9, 10: begin
        if (dut.u_product.v4_q && dut.u_product.m4_q.id == id &&
            dut.u_product.m4_q.bin == BinW'(300)) begin
          if (upset_group[p] == 9) begin
            dut.u_product.acc_q[msb_of(dut.u_product.acc_q)] = 1'b0;
          end else begin
            dut.u_product.acc_c_q[msb_of(dut.u_product.acc_c_q)] = 1'b0;
          end
          upset_done[p] = 1'b1;
        end
      end
      11, 12: begin
        for (int f = 0; f < 2; f++) begin
          if (!upset_done[p] && dut.u_product.full_q[f] && dut.u_product.ctx_q[f].id == id) begin
            if (upset_group[p] == 11) begin
              dut.u_product.ctx_q[f].hdr.norm_m[20] = !dut.u_product.ctx_q[f].hdr.norm_m[20];
            end else if (f == 0) begin
              dut.g_buf[0].u_ram.u_model.flip_bit(200, 5);
            end else begin
              dut.g_buf[1].u_ram.u_model.flip_bit(200, 5);
            end
            upset_done[p] = 1'b1;
          end
        end
      end
      13: begin
        if (dut.peak_valid && dut.peak.id == id) begin
          dut.u_peak.peak_nc_o[4] = !dut.u_peak.peak_nc_o[4];
          upset_done[p] = 1'b1;
        end
      end
      14: begin
        if (dut.peak_dup_valid && dut.peak_dup.id == id) begin
          dut.u_peak_dup.peak_emax_o[0] = !dut.u_peak_dup.peak_emax_o[0];
          upset_done[p] = 1'b1;
        end
      end
      15: begin
        if (dut.queued_valid && !dut.queued_ready && dut.queued.peak.id == id) begin
          dut.u_peak_queue.mem_q[dut.u_peak_queue.rd_ptr_q][53] =
              !dut.u_peak_queue.mem_q[dut.u_peak_queue.rd_ptr_q][53];
          upset_done[p] = 1'b1;
        end
      end
      16, 17, 18, 19, 20, 24, 25: begin
        // The phase register runs one bin ahead of the read, so a flip while bin 2 is read puts
        // the phase wrong from bin 3 on. The other upsets hit at bin 100.
        if (dut.u_refine.ctx_q.id == id && dut.u_refine.state_q == 3'd2 &&
            dut.u_refine.bin_q == BinW'((upset_group[p] == 19) ? 2 : 100)) begin
          if (upset_group[p] == 16) dut.u_refine.sum_q[2][45] = !dut.u_refine.sum_q[2][45];
          if (upset_group[p] == 17) dut.u_refine.sum_q[1][45] = !dut.u_refine.sum_q[1][45];
          if (upset_group[p] == 18) dut.u_refine.dup_sum_q[45] = !dut.u_refine.dup_sum_q[45];
          if (upset_group[p] == 19) dut.u_refine.phase_q[2][9] = !dut.u_refine.phase_q[2][9];
          if (upset_group[p] == 20) dut.u_refine.yc_re2_q[1][28] = !dut.u_refine.yc_re2_q[1][28];
          if (upset_group[p] == 24) dut.u_refine.sum_q[0][45] = !dut.u_refine.sum_q[0][45];
          if (upset_group[p] == 25) dut.u_refine.sum_q[4][45] = !dut.u_refine.sum_q[4][45];
          upset_done[p] = 1'b1;
        end
      end
      21: begin
        if (dut.u_check.state_q == 2'd1 && dut.u_check.u_result.state_q == 4'd6 &&
            dut.refined.ctx.id == id) begin
          dut.u_check.u_result.amp_q[12] = !dut.u_check.u_result.amp_q[12];
          upset_done[p] = 1'b1;
        end
      end
      22: begin
        if (dut.u_check.state_q == 2'd2 && dut.refined.ctx.id == id) begin
          dut.u_check.u_result.res_o.chi2[3] = !dut.u_check.u_result.res_o.chi2[3];
          upset_done[p] = 1'b1;
        end
      end
      23: begin
        if (dut.u_check.state_q == 2'd2 && dut.refined.ctx.id == id) begin
          dut.u_check.u_result_dup.res_o.chi2[2] = !dut.u_check.u_result_dup.res_o.chi2[2];
          upset_done[p] = 1'b1;
        end
      end
    endcase
  endtask

  // Bit 4 of step 300 is clear, so the flip skips 16 words of the set.
  always @(negedge clk) begin
    if (rst_n && misalign_pass >= 0 && !misalign_done && dut.u_fetch.order_valid &&
        dut.u_fetch.order_id == PassIdW'(pass_id[misalign_pass]) &&
        dut.u_fetch.step_q == BinW'(FetchStep)) begin
      dut.u_fetch.step_q[4] = 1'b1;
      misalign_done = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < run_passes; p++) begin
        if (upset_group[p] >= 0 && !upset_done[p] && p < passes_issued && p >= results) begin
          apply_upset(p);
        end
      end
    end
  end

  // SOURCES
  // Sources drive on the falling edge, and a beat counts as taken when valid and ready were
  // both high at the rising edge before.
  logic x_taken_q;

  always @(posedge clk) x_taken_q <= xbin_valid && xbin_ready;

  // a pass id is reused only after the result of its last pass is out
  task automatic drive_passes();
    int last_use[4] = '{-1, -1, -1, -1};
    for (int p = 0; p < run_passes; p++) begin
      while (results <= last_use[pass_id[p]]) @(negedge clk);
      last_use[pass_id[p]] = p;
      if (p > 0) repeat ($urandom_range(3)) @(negedge clk);
      pass_valid = 1'b1;
      pass.id = PassIdW'(pass_id[p]);
      pass.ch = ChW'(pass_ch[p]);
      pass.t = SidxW'(p * 1000);
      @(negedge clk);
      pass_valid = 1'b0;
      passes_issued++;
      if (p - results + 1 > max_in_flight) max_in_flight = p - results + 1;
    end
  endtask

  task automatic drive_xbin();
    for (int p = 0; p < run_passes; p++) begin
      while (passes_issued <= p) @(negedge clk);
      for (int k = 0; k < NumBins; k++) begin
        while ($urandom_range(
            99
        ) >= xvalid_percent) begin
          xbin_valid = 1'b0;
          @(negedge clk);
        end
        xbin_valid = 1'b1;
        xbin.id = PassIdW'(pass_id[p]);
        xbin.last = (k == NumBins - 1);
        xbin.bin = BinW'(x_bin[p][k]);
        xbin.re = XW'(x_re[p][k]);
        xbin.im = XW'(x_im[p][k]);
        xbin.exp = ExpW'(x_exp[p][k]);
        @(negedge clk);
        while (!x_taken_q) @(negedge clk);
      end
      xbin_valid = 1'b0;
    end
  endtask

  // a frame starts some time after its products have all left, as the inverse would
  task automatic drive_ysmp();
    for (int p = 0; p < run_passes; p++) begin
      while (ybin_frame_done[p] == 0) @(negedge clk);
      repeat ($urandom_range(ysmp_delay_max, ysmp_delay_min)) @(negedge clk);
      delay_min = DelayW11'(pass_min[p]);
      delay_max = DelayW11'(pass_max[p]);
      for (int i = 0; i < FftN; i++) begin
        while ($urandom_range(
            99
        ) < ygap_percent) begin
          ysmp_valid = 1'b0;
          @(negedge clk);
        end
        ysmp_valid = 1'b1;
        ysmp.id = PassIdW'(pass_id[p]);
        ysmp.last = (i == FftN - 1);
        ysmp.idx = FftLogN'(y_idx[p][i]);
        ysmp.y_even = FftW'(y_even[p][i]);
        ysmp.y_odd = FftW'(y_odd[p][i]);
        ysmp.exp = ExpW'(y_exp[p][i]);
        @(negedge clk);
      end
      ysmp_valid = 1'b0;
      verdict_due.push_back(cycle + longint'($urandom_range(VerdictLag)));
      verdict_pass.push_back(p);
      // the window may change between frames, never inside one
      delay_min = DelayW11'($urandom_range(2047));
      delay_max = DelayW11'($urandom_range(2047));
    end
  endtask

  task automatic idle_inputs();
    fchk_valid = 1'b0;
    fchk = '0;
    verdict_due.delete();
    verdict_pass.delete();
    pass_valid = 1'b0;
    pass = '0;
    xbin_valid = 1'b0;
    xbin = '0;
    ysmp_valid = 1'b0;
    ysmp = '0;
    delay_min = '0;
    delay_max = '1;
  endtask

  task automatic clear_progress();
    passes_issued = 0;
    ybin_frames = 0;
    ybin_beats = 0;
    results = 0;
    max_in_flight = 0;
    run_passes = num_passes;
    frame_span_max = 0;
    frame_span_min = 1 << 30;
    result_latency_max = 0;
    arith_max = 0;
    refine_max = 0;
    for (int p = 0; p < MaxPasses; p++) begin
      ybin_frame_done[p] = 0;
      upset_group[p] = -1;
      upset_done[p] = 1'b0;
    end
  endtask

  // the next groups go to the next target passes of a run
  task automatic plan_upsets();
    for (int p = 0; p < run_passes; p++) begin
      if (rounds_next < NumRoundUpsets && upset_target(p)) begin
        upset_group[p] = round_group(rounds_next);
        rounds_next++;
      end
    end
  endtask

  // one run of every pass, starting in the first cycle after reset ends
  task automatic run_all(input string name);
    longint start;
    start = cycle;
    fork
      drive_passes();
      drive_xbin();
      drive_ysmp();
    join_none
    fork
      wait (results == run_passes);
      begin
        repeat (TimeoutCycles) @(posedge clk);
        $display("ERROR: %s timeout with %0d of %0d results", name, results, run_passes);
        errors++;
      end
    join_any
    disable fork;
    repeat (50) @(posedge clk);
    if (ybin_frames != run_passes || results != run_passes) begin
      $display("ERROR: %s ended with %0d ybin frames and %0d results of %0d", name, ybin_frames,
               results, run_passes);
      errors++;
    end
    $display("%s: %0d cycles, %0d passes, at most %0d in flight, frame span %0d to %0d cycles,",
             name, cycle - start, results, max_in_flight, frame_span_min + 1, frame_span_max + 1);
    $display("%s: result at most %0d cycles after the last inverse output,", name,
             result_latency_max);
    $display("%s: refinement at most %0d cycles, result arithmetic and checks at most %0d cycles",
             name, refine_max, arith_max);
  endtask

  // The scheduler stops its passes in the cycle flush_i rises. The transform is flushed a cycle
  // later, as this unit is, so a bin that waits for its ready is held for that cycle. Traffic
  // starts again after the unit's own flush, a cycle after flush_i falls.
  task automatic flush_dut();
    logic held_valid;
    lh_xbin_t held;
    held_valid = xbin_valid && !x_taken_q;
    held = xbin;
    flush = 1'b1;
    idle_inputs();
    xbin_valid = held_valid;
    xbin = held;
    @(negedge clk);
    idle_inputs();
    repeat (FlushCycles - 1) @(negedge clk);
    flush = 1'b0;
    @(negedge clk);
    clear_progress();
  endtask

  // a flush at a point of the traffic, then a run from the first cycle after it
  localparam int NumFlushPoints = 6;
  localparam string FlushPointName[NumFlushPoints] = '{
      "header reads",
      "product and refinement",
      "refinement",
      "peak search",
      "result arithmetic",
      "the cycle of a result"
  };

  function automatic bit flush_point(input int point);
    unique case (point)
      0: return passes_issued >= 2 && dut.u_fetch.step_q == BinW'(2) && dut.u_fetch.inflight_q != 0;
      1: return ybin_frames == 2 && ybin_beats > NumBins / 2 && dut.u_fetch.inflight_q != 0;
      2: return dut.u_refine.state_q == 3'd2 && dut.u_refine.bin_q == BinW'(600);
      3: return results >= 1 && ysmp_valid && ysmp.idx == FftLogN'(300);
      4: return results >= 2 && dut.u_check.state_q == 2'd1;
      default: return results >= 3 && dut.u_check.state_q == 2'd2;
    endcase
  endfunction

  task automatic run_flushes();
    longint start;
    for (int point = 0; point < NumFlushPoints; point++) begin
      clear_progress();
      start = cycle;
      fork
        drive_passes();
        drive_xbin();
        drive_ysmp();
      join_none
      fork
        begin
          @(negedge clk);
          while (!flush_point(point)) @(negedge clk);
        end
        begin
          repeat (TimeoutCycles) @(posedge clk);
          $display("ERROR: flush point %s not reached", FlushPointName[point]);
          errors++;
        end
      join_any
      disable fork;
      $display("before flush %0d: %0d cycles, %0d passes, in %s", point, cycle - start, results,
               FlushPointName[point]);
      flush_dut();
      run_passes = 8;
      run_all($sformatf("after flush %0d", point));
    end
  endtask

  // A read step upset that skips words leaves the coefficient stream out of step. The product
  // must stop at the first header word that reaches a bin step, with every earlier result
  // exact, and a flush must then bring back exact results.
  localparam int unsigned StallCycles = 20000;  // several passes without progress

  task automatic run_misaligned();
    longint start;
    int quiet;
    misalign_pass = -1;
    for (int p = 2; p < num_passes && misalign_pass < 0; p++) begin
      if (upset_target(p)) misalign_pass = p;
    end
    misalign_done = 1'b0;
    reset_dut(3);
    start = cycle;
    fork
      drive_passes();
      drive_xbin();
      drive_ysmp();
    join_none
    quiet = 0;
    while (quiet < StallCycles && cycle - start < TimeoutCycles) begin
      @(negedge clk);
      quiet = (x_taken_q || res_valid) ? 0 : quiet + 1;
    end
    disable fork;
    $display("before the stall: %0d cycles, %0d passes, stalled in pass %0d", cycle - start,
             results, misalign_pass);
    if (!misalign_done || quiet < StallCycles || results != misalign_pass) begin
      $display("ERROR: misaligned stream: upset %0d, %0d results, stall expected after %0d",
               misalign_done, results, misalign_pass);
      errors++;
    end
    misalign_pass = -1;
    flush_dut();
    run_passes = 8;
    run_all("after the stall");
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) @(negedge clk);
    clear_progress();
    $asserton;
    rst_n = 1'b1;
  endtask

  // every vector of of_arith.txt through u_arith, one at a time
  task automatic run_arith();
    int fd, n, count, ex, h_exp, j_exp, norm_e, nc, peak, checked;
    int unsigned norm_m;
    longint amp, chi2;
    logic [SumxW-1:0] sumx;
    logic [SW-1:0] sum0, sum1, sum2, sum3, sum4;
    longint start;
    longint issued;
    longint longest;

    fd = $fopen("of_arith.txt", "r");
    if (fd == 0) $fatal(1, "of_arith.txt missing");
    n = $fscanf(fd, "%d", count);
    checked = 0;
    start = cycle;
    longest = 0;
    for (int v = 0; v < count; v++) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d %h %d %h %h %h %h %h %d %d %d",
          ex,
          h_exp,
          j_exp,
          norm_e,
          norm_m,
          sumx,
          nc,
          sum0,
          sum1,
          sum2,
          sum3,
          sum4,
          amp,
          chi2,
          peak
      );
      if (n != 15) $fatal(1, "of_arith.txt short at vector %0d", v);
      arith_in = '0;
      arith_in.ctx.id = PassIdW'(v);
      arith_in.ctx.ex = ExpW'(ex);
      arith_in.ctx.hdr.h_exp = HdrFieldW'(h_exp);
      arith_in.ctx.hdr.j_exp = HdrFieldW'(j_exp);
      arith_in.ctx.hdr.norm_e = HdrFieldW'(norm_e);
      arith_in.ctx.hdr.norm_m = NormW'(norm_m);
      arith_in.ctx.sumx = sumx;
      arith_in.ctx.rerr = v[4];
      arith_in.nc = DelayW11'(nc);
      arith_in.sums[0] = sum0;
      arith_in.sums[1] = sum1;
      arith_in.sums[2] = sum2;
      arith_in.sums[3] = sum3;
      arith_in.sums[4] = sum4;
      @(negedge clk);
      while (!arith_ready) @(negedge clk);
      arith_valid = 1'b1;
      issued = cycle;
      @(negedge clk);
      arith_valid = 1'b0;
      while (!arith_res_seen) @(negedge clk);
      if (cycle - issued > longest) longest = cycle - issued;
      if (longint'(arith_res_q.amp) != amp || longint'(arith_res_q.chi2) != chi2 ||
          int'(arith_res_q.peak) != peak || arith_res_q.id != PassIdW'(v) ||
          arith_res_q.no_coef != v[4] || arith_res_q.check_fail) begin
        if (errors < 20) begin
          $display(
              "ERROR: arithmetic vector %0d got amp %0d chi2 %0d peak %0d, expected %0d %0d %0d",
              v, arith_res_q.amp, arith_res_q.chi2, arith_res_q.peak, amp, chi2, peak);
        end
        errors++;
      end
      checked++;
    end
    $fclose(fd);
    $display("arithmetic: %0d vectors checked in %0d cycles, at most %0d cycles each", checked,
             cycle - start, longest);
  endtask

  logic arith_res_seen;
  lh_of_result_t arith_res_q;

  always @(posedge clk) begin
    if (arith_valid) arith_res_seen <= 1'b0;
    if (arith_res_valid) begin
      arith_res_seen <= 1'b1;
      arith_res_q <= arith_res;
    end
  end

  // MAIN
  initial begin
    load_files();
    idle_inputs();
    clear_progress();
    checking = 1'b1;
    cover_buffer_wait = 0;
    cover_peak_waits = 0;
    cover_coef_wait = 0;
    cover_credit_wait = 0;
    cover_overlap = 0;

    // random grants, backpressure and gaps
    grant_percent = 70;
    ready_percent = 65;
    xvalid_percent = 85;
    ygap_percent = 5;
    blackout_per_mille = 4;
    ysmp_delay_min = 20;
    ysmp_delay_max = 400;
    arith_valid = 1'b0;
    arith_in = '0;
    reset_dut(5);
    run_arith();
    run_all("stress");

    // reset while a product, a refinement and store reads are under way
    checking = 1'b0;
    clear_progress();
    fork
      drive_passes();
      drive_xbin();
      drive_ysmp();
    join_none
    fork
      wait (ybin_frames == ResetPass && ybin_beats > NumBins / 2);
      begin
        repeat (TimeoutCycles) @(posedge clk);
        $display("ERROR: reset point not reached");
        errors++;
      end
    join_any
    disable fork;
    reset_dut(3);
    checking = 1'b1;

    // full rate, every product frame must take exactly one cycle per bin
    grant_percent = 100;
    ready_percent = 100;
    xvalid_percent = 100;
    ygap_percent = 0;
    blackout_per_mille = 0;
    ysmp_delay_min = 0;
    ysmp_delay_max = 4;
    run_all("full rate");
    $display(
        "cover: buffer wait %0d, peak waits for refinement %0d, coefficient wait %0d, credit wait %0d, product and refinement together %0d",
        cover_buffer_wait, cover_peak_waits, cover_coef_wait, cover_credit_wait, cover_overlap);
    if (cover_buffer_wait == 0 || cover_peak_waits == 0 || cover_coef_wait == 0 ||
        cover_credit_wait == 0 || cover_overlap == 0) begin
      $display("ERROR: a cover point was not reached");
      errors++;
    end
    if (frame_span_max + 1 != NumBins) begin
      $display("ERROR: a frame took %0d cycles at full rate", frame_span_max + 1);
      errors++;
    end

    // flushes in mid-traffic
    grant_percent = 70;
    ready_percent = 65;
    xvalid_percent = 85;
    ygap_percent = 5;
    blackout_per_mille = 4;
    ysmp_delay_min = 20;
    ysmp_delay_max = 400;
    flush_returns = 0;
    run_flushes();
    $display("flush: %0d reads returned inside a flush", flush_returns);
    if (flush_returns == 0) begin
      $display("ERROR: no read returned inside a flush");
      errors++;
    end
    grant_percent = 100;
    ready_percent = 100;
    xvalid_percent = 100;
    ygap_percent = 0;
    blackout_per_mille = 0;
    ysmp_delay_min = 0;
    ysmp_delay_max = 4;

    // upsets, one per target pass, until every group has had one
    upsets_seen = 0;
    upsets_caught = 0;
    rounds_next = 0;
    upsets_next = FirstFetchUpset;
    for (int round = 1; rounds_next < NumRoundUpsets && round <= 4; round++) begin
      reset_dut(3);
      plan_upsets();
      run_all($sformatf("upset round %0d", round));
    end

    // Each fetch upset gets a run that ends with its target pass, because several of them leave
    // the coefficient stream out of step until the next reset or flush.
    for (int p = 2; p < num_passes && upsets_next < FirstFetchUpset + NumFetchUpsets; p++) begin
      if (upset_target(p)) begin
        reset_dut(3);
        run_passes = p + 1;
        upset_group[p] = upsets_next;
        upsets_next++;
        run_all($sformatf("fetch upset %0d", upsets_next - FirstFetchUpset));
      end
    end
    run_misaligned();
    if (return_flipped != 1) begin
      $display("ERROR: %0d returned words were flipped, one planned", return_flipped);
      errors++;
    end
    $display("upsets: %0d groups, %0d upsets applied, %0d caught", NumUpsets, upsets_seen,
             upsets_caught);
    if (rounds_next != NumRoundUpsets || upsets_next != FirstFetchUpset + NumFetchUpsets ||
        upsets_seen != NumUpsets) begin
      $display("ERROR: %0d of %0d upset groups were tried", upsets_seen, NumUpsets);
      errors++;
    end

    if (errors == 0) begin
      $display("PASS tb_of");
      $finish;
    end else begin
      $fatal(1, "FAIL tb_of with %0d errors", errors);
    end
  end

endmodule
