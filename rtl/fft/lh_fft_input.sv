// Input scheduler of the transform pipeline.
`include "lh_assert.svh"

module lh_fft_input
  import lh_pkg::*;
  import lh_fft_arith_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic                      win_valid_i,
    output logic                      win_ready_o,
    input  lh_win_beat_t              win_i,
    input  logic                      inv_started_i,
    input  logic                      inv_full_i,
    output logic                      inv_read_o,
    input  logic signed  [  FftW-1:0] inv_re_i,
    input  logic signed  [  FftW-1:0] inv_im_i,
    input  lh_fft_tag_t               inv_tag_i,
    input  logic                      written_i,      // a forward frame is complete in the split
    input  logic                      release_i,      // the split released a reorder buffer
    output logic signed  [  FftW-1:0] pipe_re_o,
    output logic signed  [  FftW-1:0] pipe_im_o,
    output lh_fft_tag_t               pipe_tag_o,
    output logic         [FaultW-1:0] fault_o         // the input register failed its parity
);

  localparam logic signed [ExpW-1:0] InExp = -ExpW'(InShift);

  typedef enum logic [1:0] {
    InIdle,
    InForward,
    InInverse
  } in_state_e;

  in_state_e state_q;
  logic [FftLogN-1:0] count_q;
  logic live_q;  // low in reset and in the first cycle after it
  logic waiting_q;  // a forward frame is not yet complete in the split
  logic [1:0] held_q;  // forward frames holding a reorder buffer
  logic idle_ready;  // a forward frame may start
  logic fwd_start;
  logic buffer_wait;  // a window waits only for a reorder buffer
  logic take;
  logic inv_last;

  // ADMISSION
  // A forward frame needs 1,024 free input cycles. An inverse frame is ready only after all
  // 1,025 products of its fill have arrived, so none may have arrived yet. The frame before
  // must be complete in its reorder buffer, which keeps forward and inverse frames taking
  // turns at the input. One of the two reorder buffers must be free: it then stays free until
  // this frame writes it, however long the filter holds the split.
  // Ready does not wait for valid, so win_valid_i reaches no output of the unit.
  assign idle_ready = live_q && (state_q == InIdle) && !inv_full_i && !inv_started_i &&
      !waiting_q && (held_q < 2'd2);
  assign buffer_wait = (state_q == InIdle) && win_valid_i && !inv_full_i && !inv_started_i &&
      !waiting_q && (held_q == 2'd2);
  assign win_ready_o = idle_ready || (state_q == InForward);
  assign take = win_valid_i && win_ready_o;
  assign fwd_start = take && (state_q == InIdle);
  assign inv_read_o = (state_q == InIdle) && inv_full_i;
  assign inv_last = inv_tag_i.valid && (inv_tag_i.idx == FftLogN'(FftN - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= 1'b0;
      state_q   <= InIdle;
      count_q   <= '0;
      waiting_q <= 1'b0;
      held_q    <= '0;
    end else if (flush_i) begin
      live_q    <= 1'b0;
      state_q   <= InIdle;
      count_q   <= '0;
      waiting_q <= 1'b0;
      held_q    <= '0;
    end else begin
      live_q <= 1'b1;
      unique case (state_q)
        InIdle: begin
          if (inv_read_o) state_q <= InInverse;
          else if (take) state_q <= InForward;
        end
        InForward: begin
          if (take && count_q == FftLogN'(FftN - 1)) state_q <= InIdle;
        end
        default: begin
          if (inv_last) state_q <= InIdle;
        end
      endcase
      if (take) count_q <= count_q + 1'b1;

      if (fwd_start) waiting_q <= 1'b1;
      else if (written_i) waiting_q <= 1'b0;

      if (fwd_start && !release_i) held_q <= held_q + 1'b1;
      else if (release_i && !fwd_start) held_q <= held_q - 1'b1;
    end
  end

  // PIPELINE INPUT
  // The parities are taken from the sources in parallel with the select, so the register is
  // checked against the beat at the port and an upset of it fails the pass.
  logic signed [FftW-1:0] pipe_re_q, pipe_im_q;
  lh_fft_tag_t pipe_tag_q;
  logic pipe_par_q;  // parity of both parts
  logic pipe_tag_par_q;  // parity of the tag
  logic [FaultW-1:0] fault_q;
  logic win_par, inv_par;
  logic win_tag_par, inv_tag_par;
  logic pipe_bad;

  assign win_par = ^{win_i.x_even, win_i.x_odd};
  assign inv_par = ^{inv_re_i, inv_im_i};
  assign win_tag_par = ^{1'b1, win_i.id, count_q, InExp};
  assign inv_tag_par = ^inv_tag_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_tag_q <= '0;
      pipe_tag_par_q <= 1'b0;
    end else if (flush_i) begin
      pipe_tag_q <= '0;
      pipe_tag_par_q <= 1'b0;
    end else if (take) begin
      pipe_tag_q <= '{valid: 1'b1, inv: 1'b0, id: win_i.id, idx: count_q, exp: InExp};
      pipe_tag_par_q <= win_tag_par;
    end else begin
      pipe_tag_q <= inv_tag_i;
      pipe_tag_par_q <= inv_tag_par;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      pipe_re_q  <= FftW'(win_i.x_even) <<< InShift;
      pipe_im_q  <= FftW'(win_i.x_odd) <<< InShift;
      pipe_par_q <= win_par;
    end else begin
      pipe_re_q  <= inv_re_i;
      pipe_im_q  <= inv_im_i;
      pipe_par_q <= inv_par;
    end
  end

  assign pipe_bad = (^{pipe_re_q, pipe_im_q} != pipe_par_q) || (^pipe_tag_q != pipe_tag_par_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else if (flush_i) begin
      fault_q <= '0;
    end else begin
      fault_q <= pipe_bad ? fault_of(pipe_tag_q.valid, {pipe_tag_q.inv, pipe_tag_q.id}) : '0;
    end
  end

  assign fault_o = fault_q;

  assign pipe_re_o = pipe_re_q;
  assign pipe_im_o = pipe_im_q;
  assign pipe_tag_o = pipe_tag_q;

  `LH_ASSERT(WinNoGap, (state_q == InForward) && !flush_i |-> win_valid_i, clk_i, rst_ni)
  `LH_ASSERT(WinLastBeat, take |-> (win_i.last == (count_q == FftLogN'(FftN - 1))), clk_i, rst_ni)
  `LH_ASSERT(InputOneSource, !(take && inv_tag_i.valid), clk_i, rst_ni)
  `LH_ASSERT(InverseNotBlocked, (state_q == InForward) |-> !inv_full_i, clk_i, rst_ni)
  `LH_COVER(ReorderWait, buffer_wait, clk_i, rst_ni)
  `LH_ASSERT(HeldBound, held_q <= 2'd2, clk_i, rst_ni)
  `LH_ASSERT(WrittenOnce, written_i |-> (waiting_q && !fwd_start), clk_i, rst_ni)
  `LH_ASSERT(HeldRelease, release_i |-> (held_q != '0), clk_i, rst_ni)
  `LH_ASSERT(InputParity, !(pipe_tag_q.valid && pipe_bad), clk_i, rst_ni)
  `LH_ASSERT(InverseOnlyInInverse, inv_tag_i.valid |-> (state_q == InInverse), clk_i, rst_ni)

endmodule
