// Trigger FIR over the decimated history, two time-shared multiply-accumulators.
`include "lh_assert.svh"

module lh_front_fir
  import lh_pkg::*;
#(
    localparam int unsigned SlotW = $clog2(FirTaps),
    localparam int unsigned NumPairs = NumCh / 2,
    localparam int unsigned PairW = $clog2(NumPairs)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      dec_valid_i,
    input  logic signed [   DecW-1:0] dec_i      [  NumCh],
    input  logic        [  SlotW-1:0] slot_i,                // history slot of the closed block
    input  logic        [FirTapW-1:0] fir_tap_i  [FirTaps],
    output logic signed [FirAccW-1:0] s_now_o    [  NumCh],
    output logic signed [FirAccW-1:0] s_old_o    [  NumCh],
    output logic                      busy_o
);

  localparam int unsigned HistDepth = 512;  // 384 words used, rounded up to a macro depth
  localparam int unsigned HistAddrW = $clog2(HistDepth);
  localparam int unsigned HistW = 2 * DecW;
  localparam int unsigned PhaseW = SlotW + 1;
  localparam int unsigned ProdW = DecW + FirTapW;
  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(FirTaps);
  localparam logic [PairW-1:0] LastPair = PairW'(NumPairs - 1);

  // SEQUENCER
  // Phase 0 writes the new pair of block sums, phases 1 to 64 read taps 0 to 63 of the pair.
  logic busy_q;
  logic [PairW-1:0] pair_q;
  logic [PhaseW-1:0] phase_q;
  logic [SlotW-1:0] slot_q;
  logic [SlotW-1:0] tap_index;

  assign tap_index = SlotW'(phase_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      pair_q  <= '0;
      phase_q <= '0;
      slot_q  <= '0;
    end else if (dec_valid_i) begin
      busy_q  <= 1'b1;
      pair_q  <= '0;
      phase_q <= '0;
      slot_q  <= slot_i;
    end else if (busy_q) begin
      if (phase_q == LastPhase) begin
        phase_q <= '0;
        pair_q  <= pair_q + 1'b1;
        if (pair_q == LastPair) begin
          busy_q <= 1'b0;
        end
      end else begin
        phase_q <= phase_q + 1'b1;
      end
    end
  end

  // HISTORY RAM
  logic ram_we;
  logic [HistAddrW-1:0] ram_addr;
  logic [HistW-1:0] ram_wdata;
  logic [HistW-1:0] ram_rdata;
  logic [SlotW-1:0] read_slot;

  assign ram_we = busy_q && (phase_q == '0);
  assign read_slot = ram_we ? slot_q : slot_q - tap_index;
  assign ram_addr = {pair_q, read_slot};
  assign ram_wdata = {dec_i[2*pair_q+1], dec_i[2*pair_q]};

  lh_ram_1p #(
      .Depth(HistDepth),
      .Width(HistW)
  ) u_hist (
      .clk_i  (clk_i),
      .req_i  (busy_q),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .wmask_i('1),
      .rdata_o(ram_rdata)
  );

  // READ STAGE
  logic rd_valid_q;
  logic rd_first_q;
  logic rd_last_q;
  logic [PairW-1:0] rd_pair_q;
  logic signed [FirTapW-1:0] tap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= busy_q && !ram_we;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_first_q <= phase_q == PhaseW'(1);
    rd_last_q <= phase_q == LastPhase;
    rd_pair_q <= pair_q;
    tap_q <= fir_tap_i[tap_index];
  end

  // DATA STAGE
  // The history macro's read data is registered before the multipliers, because its
  // clock-to-output delay leaves too little of the cycle for a full product.
  logic data_valid_q;
  logic data_first_q;
  logic data_last_q;
  logic [PairW-1:0] data_pair_q;
  logic signed [FirTapW-1:0] data_tap_q;
  logic signed [DecW-1:0] d_even_q;
  logic signed [DecW-1:0] d_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= rd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    data_first_q <= rd_first_q;
    data_last_q <= rd_last_q;
    data_pair_q <= rd_pair_q;
    data_tap_q <= tap_q;
    d_even_q <= ram_rdata[DecW-1:0];
    d_odd_q <= ram_rdata[HistW-1:DecW];
  end

  // MULTIPLY STAGE
  logic mul_valid_q;
  logic mul_first_q;
  logic mul_last_q;
  logic [PairW-1:0] mul_pair_q;
  logic signed [ProdW-1:0] prod_even_q;
  logic signed [ProdW-1:0] prod_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= data_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    mul_first_q <= data_first_q;
    mul_last_q  <= data_last_q;
    mul_pair_q  <= data_pair_q;
    prod_even_q <= d_even_q * data_tap_q;
    prod_odd_q  <= d_odd_q * data_tap_q;
  end

  // ACCUMULATE STAGE
  logic signed [FirAccW-1:0] acc_even_q;
  logic signed [FirAccW-1:0] acc_odd_q;
  logic signed [FirAccW-1:0] sum_even;
  logic signed [FirAccW-1:0] sum_odd;
  logic signed [FirAccW-1:0] s_now_q[NumCh];
  logic signed [FirAccW-1:0] s_old_q[NumCh];

  assign sum_even = (mul_first_q ? '0 : acc_even_q) + FirAccW'(prod_even_q);
  assign sum_odd  = (mul_first_q ? '0 : acc_odd_q) + FirAccW'(prod_odd_q);

  always_ff @(posedge clk_i) begin
    if (mul_valid_q) begin
      acc_even_q <= sum_even;
      acc_odd_q  <= sum_odd;
    end
    if (mul_valid_q && mul_last_q) begin
      s_now_q[2*mul_pair_q]   <= sum_even;
      s_now_q[2*mul_pair_q+1] <= sum_odd;
      s_old_q[2*mul_pair_q]   <= s_now_q[2*mul_pair_q];
      s_old_q[2*mul_pair_q+1] <= s_now_q[2*mul_pair_q+1];
    end
  end


  assign s_now_o = s_now_q;
  assign s_old_o = s_old_q;
  assign busy_o  = busy_q;

  // ASSERTIONS
  `LH_ASSERT(NoBlockWhileBusy, dec_valid_i |-> !busy_q, clk_i, rst_ni)
  `LH_ASSERT(PairInRange, busy_q |-> pair_q <= LastPair, clk_i, rst_ni)
  `LH_ASSERT(FirstBeforeLast, (mul_valid_q && mul_last_q) |-> !mul_first_q, clk_i, rst_ni)

endmodule
