// Optimal filter: per-bin product, coarse peak search, refinement, amplitude and chi-square.
`include "lh_assert.svh"

module lh_of
  import lh_pkg::*;
  import lh_of_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  logic                         pass_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lh_pass_cmd_t                 pass_i,        // the trigger time is not needed here
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [DelayW11-1:0] delay_min_i,
    input  logic          [DelayW11-1:0] delay_max_i,
    input  logic                         xbin_valid_i,
    output logic                         xbin_ready_o,
    input  lh_xbin_t                     xbin_i,
    output logic                         ybin_valid_o,
    input  logic                         ybin_ready_i,
    output lh_ybin_t                     ybin_o,
    input  logic                         ysmp_valid_i,
    input  lh_ysmp_t                     ysmp_i,
    input  logic                         fchk_valid_i,
    input  lh_fft_chk_t                  fchk_i,
    output logic                         cs_req_o,
    output lh_cs_addr_t                  cs_addr_o,
    input  logic                         cs_gnt_i,
    input  logic                         cs_rvalid_i,
    input  logic          [PayloadW-1:0] cs_rdata_i,
    input  logic                         cs_rerr_i,
    input  lh_cs_rtag_t                  cs_rtag_i,
    output logic                         res_valid_o,
    output lh_of_result_t                res_o
);

  localparam int unsigned PeakQueue = 2;  // one per check buffer

  // FLUSH
  // The scheduler's flush is registered once on entry, and the whole unit flushes on this
  // flop. The unit is therefore flushed one cycle after flush_i, for as many cycles.
  logic flush_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_i;
    end
  end

  // COEFFICIENT READS
  logic coef_valid;
  logic coef_ready;
  logic [PayloadW-1:0] coef;
  logic [SetWordW-1:0] coef_word;
  logic coef_rerr;
  logic coef_fail;

  lh_of_fetch u_fetch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_q),
      .pass_valid_i(pass_valid_i),
      .pass_id_i(pass_i.id),
      .pass_ch_i(pass_i.ch),
      .cs_req_o(cs_req_o),
      .cs_addr_o(cs_addr_o),
      .cs_gnt_i(cs_gnt_i),
      .cs_rvalid_i(cs_rvalid_i),
      .cs_rdata_i(cs_rdata_i),
      .cs_rerr_i(cs_rerr_i),
      .cs_rtag_i(cs_rtag_i),
      .coef_valid_o(coef_valid),
      .coef_ready_i(coef_ready),
      .coef_o(coef),
      .coef_word_o(coef_word),
      .coef_rerr_o(coef_rerr),
      .coef_fail_o(coef_fail)
  );

  // PRODUCT
  logic cb_we;
  logic cb_buf;
  logic [BufAddrW-1:0] cb_addr;
  logic [BufWordW-1:0] cb_wdata;
  logic [1:0][CtxW-1:0] ctx;
  logic [1:0] full;
  logic [1:0] release_buf;

  lh_of_product u_product (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_q),
      .xbin_valid_i(xbin_valid_i),
      .xbin_ready_o(xbin_ready_o),
      .xbin_i(xbin_i),
      .coef_valid_i(coef_valid),
      .coef_ready_o(coef_ready),
      .coef_i(coef),
      .coef_word_i(coef_word),
      .coef_rerr_i(coef_rerr),
      .coef_fail_i(coef_fail),
      .ybin_valid_o(ybin_valid_o),
      .ybin_ready_i(ybin_ready_i),
      .ybin_o(ybin_o),
      .cb_we_o(cb_we),
      .cb_buf_o(cb_buf),
      .cb_addr_o(cb_addr),
      .cb_wdata_o(cb_wdata),
      .ctx_o(ctx),
      .full_o(full),
      .release_i(release_buf)
  );

  // CHECK BUFFERS
  logic rd_req;
  logic rd_buf;
  logic [BufAddrW-1:0] rd_addr;
  logic [1:0][BufWordW-1:0] buf_rdata;
  logic [1:0] buf_write;
  logic [1:0] buf_read;

  for (genvar b = 0; b < 2; b++) begin : g_buf
    assign buf_write[b] = cb_we && (cb_buf == 1'(b));
    assign buf_read[b]  = rd_req && (rd_buf == 1'(b));

    lh_ram_1p #(
        .Depth(FftN),
        .Width(BufWordW)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(buf_write[b] || buf_read[b]),
        .we_i(buf_write[b]),
        .addr_i(buf_write[b] ? cb_addr : rd_addr),
        .wdata_i(cb_wdata),
        .wmask_i('1),
        .rdata_o(buf_rdata[b])
    );
  end

  // COARSE PEAK
  // Two searches on the same beats, each registering its own inputs. Their outputs must agree.
  logic peak_valid, peak_dup_valid;
  lh_of_peak_t peak, peak_dup;
  lh_of_side_t side;
  logic peak_in_ready;
  logic queued_valid;
  logic queued_ready;
  lh_of_side_t queued;

  lh_of_peak u_peak (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_q),
      .delay_min_i(delay_min_i),
      .delay_max_i(delay_max_i),
      .ysmp_valid_i(ysmp_valid_i),
      .ysmp_i(ysmp_i),
      .peak_valid_o(peak_valid),
      .peak_id_o(peak.id),
      .peak_nc_o(peak.nc),
      .peak_key_o(peak.key),
      .peak_emax_o(peak.emax)
  );

  lh_of_peak u_peak_dup (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_q),
      .delay_min_i(delay_min_i),
      .delay_max_i(delay_max_i),
      .ysmp_valid_i(ysmp_valid_i),
      .ysmp_i(ysmp_i),
      .peak_valid_o(peak_dup_valid),
      .peak_id_o(peak_dup.id),
      .peak_nc_o(peak_dup.nc),
      .peak_key_o(peak_dup.key),
      .peak_emax_o(peak_dup.emax)
  );

  assign side.peak = peak;
  assign side.nc_dup = peak_dup.nc;
  assign side.mismatch = !peak_dup_valid || (peak_dup != peak);

  lh_fifo #(
      .Width(SideW),
      .Depth(PeakQueue)
  ) u_peak_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(flush_q),
      .in_valid_i(peak_valid && !flush_q),
      .in_ready_o(peak_in_ready),
      .in_data_i(side),
      .out_valid_o(queued_valid),
      .out_ready_i(queued_ready),
      .out_data_o(queued),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The entry is kept for the checks until the result leaves, which is before the next load.
  lh_of_side_t side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
    end else if (flush_q) begin
      side_q <= '0;
    end else if (queued_valid && queued_ready) begin
      side_q <= queued;
    end
  end

  // REFINEMENT
  logic refined_valid;
  logic refined_ready;
  lh_of_refined_t refined;

  lh_of_refine u_refine (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_q),
      .peak_valid_i(queued_valid),
      .peak_ready_o(queued_ready),
      .peak_id_i(queued.peak.id),
      .peak_nc_i(queued.peak.nc),
      .peak_nc_dup_i(queued.nc_dup),
      .ctx_i(ctx),
      .full_i(full),
      .release_o(release_buf),
      .rd_req_o(rd_req),
      .rd_buf_o(rd_buf),
      .rd_addr_o(rd_addr),
      .rd_data_i(buf_rdata[rd_buf]),
      .refined_valid_o(refined_valid),
      .refined_ready_i(refined_ready),
      .refined_o(refined)
  );

  // RESULT AND CHECKS
  lh_of_check u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_q),
      .refined_valid_i(refined_valid),
      .refined_ready_o(refined_ready),
      .refined_i(refined),
      .side_i(side_q),
      .fchk_valid_i(fchk_valid_i),
      .fchk_i(fchk_i),
      .res_valid_o(res_valid_o),
      .res_o(res_o)
  );

  // PASS IDS IN USE
  // Kept for the assertions only, so synthesis removes it.
  logic [2**PassIdW-1:0] id_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
    end else if (flush_q) begin
      id_busy_q <= '0;
    end else begin
      for (int i = 0; i < 2 ** PassIdW; i++) begin
        if (pass_valid_i && pass_i.id == PassIdW'(i)) id_busy_q[i] <= 1'b1;
        else if (res_valid_o && res_o.id == PassIdW'(i)) id_busy_q[i] <= 1'b0;
      end
    end
  end

  `LH_ASSERT(PassIdFree, pass_valid_i |-> !id_busy_q[pass_i.id], clk_i, rst_ni)
  `LH_ASSERT(ResultIdBusy, res_valid_o |-> id_busy_q[res_o.id], clk_i, rst_ni)
  `LH_ASSERT(BufPortFree, (buf_write & buf_read) == '0, clk_i, rst_ni)
  `LH_ASSERT(PeakQueueNoOverflow, (peak_valid && !flush_q) |-> peak_in_ready, clk_i, rst_ni)
  `LH_ASSERT(QuietInFlush, flush_q |-> !(xbin_ready_o || ybin_valid_o || cs_req_o || res_valid_o),
             clk_i, rst_ni)
  `LH_ASSERT_KNOWN(ResValidKnown, res_valid_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(CsReqKnown, cs_req_o, clk_i, rst_ni)
  `LH_ASSERT_KNOWN(XbinReadyKnown, xbin_ready_o, clk_i, rst_ni)

endmodule
