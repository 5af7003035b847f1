// Coefficient reads for the product, one channel set per pass in arrival order.
`include "lh_assert.svh"

module lh_of_fetch
  import lh_pkg::*;
#(
    parameter int unsigned Depth = 8  // prefetched words
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       pass_valid_i,
    input  logic        [ PassIdW-1:0] pass_id_i,
    input  logic        [     ChW-1:0] pass_ch_i,
    output logic                       cs_req_o,
    output lh_cs_addr_t                cs_addr_o,
    input  logic                       cs_gnt_i,
    input  logic                       cs_rvalid_i,
    input  logic        [PayloadW-1:0] cs_rdata_i,
    input  logic                       cs_rerr_i,
    output logic                       coef_valid_o,
    input  logic                       coef_ready_i,
    output logic        [PayloadW-1:0] coef_o,
    output logic                       coef_rerr_o,
    output logic                       coef_perr_o
);

  localparam int unsigned NumIds = 2 ** PassIdW;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned StepW = BinW;  // word step within a pass, 0 .. 1025
  localparam int unsigned LastStep = NumBins;  // two header words, then bins 1 .. 1024

  // PASS TABLE
  logic [ChW-1:0] channel_q[NumIds];
  logic order_ready;
  logic order_valid;
  logic order_pop;
  logic [PassIdW-1:0] order_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumIds; i++) channel_q[i] <= '0;
    end else if (pass_valid_i) begin
      channel_q[pass_id_i] <= pass_ch_i;
    end
  end

  lh_fifo #(
      .Width(PassIdW),
      .Depth(NumIds)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .in_valid_i(pass_valid_i),
      .in_ready_o(order_ready),
      .in_data_i(pass_id_i),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o(order_id),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // READ SEQUENCE
  // Bin 0 is never read because the product takes its coefficients as zero.
  logic [StepW-1:0] step_q;
  logic [CountW-1:0] inflight_q;
  logic [CountW-1:0] fifo_count;
  logic [StepW-1:0] pair;
  logic [SetWordW-1:0] word;
  logic room;
  logic grant;

  assign pair = step_q - StepW'(1);

  always_comb begin
    if (step_q == '0) begin
      word = SetWordW'(WordHdrExp);
    end else if (step_q == StepW'(1)) begin
      word = SetWordW'(WordNorm);
    end else if (pair[0]) begin
      word = SetWordW'(FftN) - SetWordW'(pair >> 1);
    end else begin
      word = SetWordW'(pair >> 1);
    end
  end

  assign room = (CountW + 1)'(fifo_count) + (CountW + 1)'(inflight_q) < (CountW + 1)'(Depth);
  assign cs_req_o = order_valid && room;
  assign cs_addr_o.set = SetIdW'(channel_q[order_id]);
  assign cs_addr_o.word = word;
  assign grant = cs_req_o && cs_gnt_i;
  assign order_pop = grant && (step_q == StepW'(LastStep));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (grant) begin
      step_q <= (step_q == StepW'(LastStep)) ? '0 : step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (grant && !cs_rvalid_i) begin
      inflight_q <= inflight_q + 1'b1;
    end else if (!grant && cs_rvalid_i) begin
      inflight_q <= inflight_q - 1'b1;
    end
  end

  // PREFETCH BUFFER
  // A parity bit is stored with every word and checked as the word leaves.
  logic fifo_in_ready;
  logic coef_par;

  assign coef_perr_o = coef_valid_o && (^{coef_par, coef_o});

  lh_fifo #(
      .Width(PayloadW + 2),
      .Depth(Depth)
  ) u_prefetch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(1'b0),
      .in_valid_i(cs_rvalid_i),
      .in_ready_o(fifo_in_ready),
      .in_data_i({cs_rerr_i, ^cs_rdata_i, cs_rdata_i}),
      .out_valid_o(coef_valid_o),
      .out_ready_i(coef_ready_i),
      .out_data_o({coef_rerr_o, coef_par, coef_o}),
      .count_o(fifo_count)
  );

  `LH_ASSERT(OrderNoOverflow, pass_valid_i |-> order_ready, clk_i, rst_ni)
  `LH_ASSERT(PrefetchNoOverflow, cs_rvalid_i |-> fifo_in_ready, clk_i, rst_ni)
  `LH_ASSERT(ReadOnlyRequested, cs_rvalid_i |-> (inflight_q != '0), clk_i, rst_ni)
  `LH_ASSERT_HANDSHAKE(CsReqHeld, cs_req_o, cs_gnt_i, cs_addr_o, clk_i, rst_ni)
  `LH_ASSERT(GrantOnlyRequested, cs_gnt_i |-> cs_req_o, clk_i, rst_ni)

endmodule
