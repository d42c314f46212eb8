// =============================================================================
// tdbs_ego_fit.sv : fit list, RANSAC hypotheses and least-squares refit
// =============================================================================

module tdbs_ego_fit
  import tdbs_ego_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_start,
    input  logic        [     15:0] i_seq,
    input  logic                    i_ref_valid,
    input  logic signed [  U_W-1:0] i_ref_x,
    input  logic signed [  U_W-1:0] i_ref_y,
    input  logic        [     15:0] i_gate,
    input  logic                    i_entry_valid,
    input  fit_entry_t              i_entry,
    input  logic                    i_fill_done,
    output logic                    o_done,
    output logic                    o_valid,
    output logic signed [VEL_W-1:0] o_vx,
    output logic signed [VEL_W-1:0] o_vy,
    output logic        [CNT_W-1:0] o_inliers,
    output logic        [CNT_W-1:0] o_usable,
    output logic                    o_idle
);

  localparam int ENTRY_W = $bits(fit_entry_t);
  localparam int WORDS = 512;
  localparam int ADDR_W = $clog2(WORDS);
  localparam int DRAW_W = 16;
  localparam int PICK_W = DRAW_W + CNT_W;
  localparam int DRAIN = 7;
  localparam int DRAIN_W = 4;
  localparam int GAP_W = U_W + 2;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_FILL,
    ST_TAIL,
    ST_DRAW1,
    ST_DRAW2,
    ST_PICK,
    ST_PAIR,
    ST_READ_A,
    ST_READ_B,
    ST_CAPTURE,
    ST_SOLVE_PAIR,
    ST_PAIR_WAIT,
    ST_HYPOTHESIS,
    ST_DISTANCE,
    ST_TOLERANCE,
    ST_EVAL,
    ST_DRAIN,
    ST_NEXT,
    ST_REFIT,
    ST_SOLVE,
    ST_SOLVE_WAIT,
    ST_RECENTRE,
    ST_FINISH
  } state_e;

  // consensus, first refit, narrow second refit
  typedef enum logic [1:0] {
    PASS_CONSENSUS,
    PASS_FIRST,
    PASS_SECOND
  } pass_e;

  function automatic logic [31:0] lfsr_draw(input logic [31:0] value);
    logic [31:0] state;
    state = value;
    for (int i = 0; i < DRAW_W; i++) begin
      state = (state >> 1) ^ (state[0] ? LFSR_TAPS : '0);
    end
    return state;
  endfunction

  state_e                      state_r;
  state_e                      state_nxt;
  logic                        fit_valid_r;
  logic signed [    VEL_W-1:0] fit_vx_r;
  logic signed [    VEL_W-1:0] fit_vy_r;
  logic        [    CNT_W-1:0] inliers_r;

  // ===========================================================================
  // Fit list
  // ===========================================================================
  // Two entries a word, written as pairs because the macro has no write mask.
  logic        [    CNT_W-1:0] usable_r;
  fit_entry_t                  pending_r;
  logic                        ram_en;
  logic                        ram_we;
  logic        [   ADDR_W-1:0] ram_addr;
  logic        [2*ENTRY_W-1:0] ram_wdata;
  logic        [2*ENTRY_W-1:0] ram_rdata;
  logic        [   ADDR_W-1:0] eval_addr_r;
  logic        [   ADDR_W-1:0] last_word;
  logic        [    CNT_W-1:0] pick_a_r;
  logic        [    CNT_W-1:0] pick_b_r;

  assign last_word = ADDR_W'((usable_r - 1'b1) >> 1);

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = eval_addr_r;
    ram_wdata = {i_entry, pending_r};
    case (state_r)
      ST_FILL: begin
        ram_en   = i_entry_valid && usable_r[0];
        ram_we   = 1'b1;
        ram_addr = ADDR_W'(usable_r >> 1);
      end
      ST_TAIL: begin
        ram_en    = usable_r[0];
        ram_we    = 1'b1;
        ram_addr  = ADDR_W'(usable_r >> 1);
        ram_wdata = {ENTRY_W'(0), pending_r};
      end
      ST_READ_A: begin
        ram_en   = 1'b1;
        ram_addr = ADDR_W'(pick_a_r >> 1);
      end
      ST_READ_B: begin
        ram_en   = 1'b1;
        ram_addr = ADDR_W'(pick_b_r >> 1);
      end
      ST_EVAL: begin
        ram_en = 1'b1;
      end
      default: begin
      end
    endcase
  end

  tdbs_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(2 * ENTRY_W)
  ) u_list (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      usable_r <= '0;
    end else if (state_r == ST_IDLE && i_start) begin
      usable_r <= '0;
    end else if (state_r == ST_FILL && i_entry_valid) begin
      usable_r <= usable_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_FILL && i_entry_valid && !usable_r[0]) begin
      pending_r <= i_entry;
    end
  end

  // ===========================================================================
  // Pair draw
  // ===========================================================================
  logic [         31:0] lfsr_r;
  logic [   DRAW_W-1:0] draw1_r;
  logic [   DRAW_W-1:0] draw2_r;
  logic [   PICK_W-1:0] pick1_r;
  logic [   PICK_W-1:0] pick2_r;
  logic [      CNT_W:0] pick_b;
  logic [HYP_IDX_W-1:0] hyp_r;

  assign pick_b = (CNT_W + 1)'(pick1_r[PICK_W-1:DRAW_W]) + 1'b1 +
      (CNT_W + 1)'(pick2_r[PICK_W-1:DRAW_W]);

  always_ff @(posedge i_clk) begin
    logic [31:0] next;
    next = lfsr_draw(lfsr_r);
    if (state_r == ST_TAIL) begin
      lfsr_r <= {i_seq, ~i_seq};
    end else if (state_r == ST_DRAW1 || state_r == ST_DRAW2) begin
      lfsr_r <= next;
    end
    if (state_r == ST_DRAW1) begin
      draw1_r <= next[DRAW_W-1:0];
    end
    if (state_r == ST_DRAW2) begin
      draw2_r <= next[DRAW_W-1:0];
    end
    if (state_r == ST_PICK) begin
      pick1_r <= draw1_r * PICK_W'(usable_r);
      pick2_r <= draw2_r * PICK_W'(usable_r - 1'b1);
    end
    if (state_r == ST_PAIR) begin
      pick_a_r <= pick1_r[PICK_W-1:DRAW_W];
      pick_b_r <= (pick_b >= (CNT_W + 1)'(usable_r)) ? CNT_W'(pick_b - (CNT_W + 1)'(usable_r)) :
          CNT_W'(pick_b);
    end
  end

  // ===========================================================================
  // Two-point solve
  // ===========================================================================
  fit_entry_t            entry_a_r;
  fit_entry_t            entry_b_r;
  fit_entry_t            half_a;
  fit_entry_t            half_b;
  logic                  pair_done;
  logic                  pair_valid;
  logic signed [U_W-1:0] pair_ux;
  logic signed [U_W-1:0] pair_uy;
  logic                  pair_idle;

  assign half_a = pick_a_r[0] ? ram_rdata[2*ENTRY_W-1:ENTRY_W] : ram_rdata[ENTRY_W-1:0];
  assign half_b = pick_b_r[0] ? ram_rdata[2*ENTRY_W-1:ENTRY_W] : ram_rdata[ENTRY_W-1:0];

  always_ff @(posedge i_clk) begin
    if (state_r == ST_READ_B) begin
      entry_a_r <= half_a;
    end
    if (state_r == ST_CAPTURE) begin
      entry_b_r <= half_b;
    end
  end

  tdbs_ego_pair u_pair (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (i_flush),
      .i_start  (state_r == ST_SOLVE_PAIR),
      .i_entry_a(entry_a_r),
      .i_entry_b(entry_b_r),
      .o_done   (pair_done),
      .o_valid  (pair_valid),
      .o_ux     (pair_ux),
      .o_uy     (pair_uy),
      .o_idle   (pair_idle)
  );

  // ===========================================================================
  // Current and best hypothesis
  // ===========================================================================
  logic signed [  U_W-1:0] ux_r;
  logic signed [  U_W-1:0] uy_r;
  logic        [TAU_W-1:0] tau_r;
  logic signed [  U_W-1:0] best_ux_r;
  logic signed [  U_W-1:0] best_uy_r;
  logic        [CNT_W-1:0] best_count_r;
  logic signed [  U_W-1:0] near_ux_r;
  logic signed [  U_W-1:0] near_uy_r;
  logic        [CNT_W-1:0] near_count_r;
  logic        [CNT_W-1:0] ref_count_r;
  logic                    near_r;
  logic                    take_near;
  logic                    take_ref;
  logic        [CNT_W-1:0] count_r;
  logic        [  U_W-1:0] ux_mag;
  logic        [  U_W-1:0] uy_mag;
  logic                    use_ref;
  pass_e                   pass_r;
  logic        [GAP_W-1:0] gap_x_r;
  logic        [GAP_W-1:0] gap_y_r;
  logic        [  TAU_W:0] tau_wide;

  // With a reference the first hypothesis is the reference itself. It is
  // refitted when it holds enough inliers for a valid refit, else the best
  // hypothesis near it, so that a traffic jam cannot outvote or tilt the
  // stationary band.
  assign use_ref = i_ref_valid && hyp_r == '0;
  assign take_ref = i_ref_valid && ref_count_r >= CNT_W'(MIN_INLIERS) &&
      {ref_count_r, 2'b0} >= (CNT_W + 2)'(usable_r);
  assign take_near = near_count_r >= CNT_W'(MIN_INLIERS) &&
      {near_count_r, 2'b0} >= (CNT_W + 2)'(usable_r);
  assign ux_mag = ux_r[U_W-1] ? U_W'(-ux_r) : U_W'(ux_r);
  assign uy_mag = uy_r[U_W-1] ? U_W'(-uy_r) : U_W'(uy_r);
  assign tau_wide = (TAU_W + 1)'(TOL) + (TAU_W + 1)'((U_W + 1)'(ux_mag) + (U_W + 1)'(uy_mag) >>
                                                     TOL_SHIFT);

  always_ff @(posedge i_clk) begin
    logic signed [GAP_W-1:0] gap_x;
    logic signed [GAP_W-1:0] gap_y;
    gap_x = GAP_W'(ux_r) - GAP_W'(i_ref_x);
    gap_y = GAP_W'(uy_r) - GAP_W'(i_ref_y);

    if (state_r == ST_HYPOTHESIS) begin
      if (use_ref) begin
        ux_r <= i_ref_x;
        uy_r <= i_ref_y;
      end else begin
        ux_r <= pair_ux;
        uy_r <= pair_uy;
      end
    end
    if (state_r == ST_DISTANCE) begin
      gap_x_r <= gap_x[GAP_W-1] ? -gap_x : gap_x;
      gap_y_r <= gap_y[GAP_W-1] ? -gap_y : gap_y;
    end
    if (state_r == ST_TOLERANCE) begin
      tau_r  <= (pass_r == PASS_SECOND) ? TAU_W'(tau_wide >> NARROW) : TAU_W'(tau_wide);
      near_r <= !i_ref_valid || hyp_r == '0 || gap_x_r + gap_y_r <= GAP_W'(i_gate);
    end
    if (state_r == ST_NEXT && count_r > best_count_r) begin
      best_ux_r <= ux_r;
      best_uy_r <= uy_r;
    end
    if (state_r == ST_NEXT && near_r && count_r > near_count_r) begin
      near_ux_r <= ux_r;
      near_uy_r <= uy_r;
    end
    if (state_r == ST_REFIT) begin
      if (take_ref) begin
        ux_r <= i_ref_x;
        uy_r <= i_ref_y;
      end else begin
        ux_r <= take_near ? near_ux_r : best_ux_r;
        uy_r <= take_near ? near_uy_r : best_uy_r;
      end
    end
    if (state_r == ST_RECENTRE) begin
      ux_r <= round_to_q8(fit_vx_r);
      uy_r <= round_to_q8(fit_vy_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hyp_r        <= '0;
      best_count_r <= '0;
      near_count_r <= '0;
      ref_count_r  <= '0;
      pass_r       <= PASS_CONSENSUS;
    end else begin
      if (state_r == ST_TAIL) begin
        hyp_r        <= '0;
        best_count_r <= '0;
        near_count_r <= '0;
        ref_count_r  <= '0;
        pass_r       <= PASS_CONSENSUS;
      end
      if (state_r == ST_NEXT) begin
        hyp_r <= hyp_r + 1'b1;
        if (hyp_r == '0) begin
          ref_count_r <= count_r;
        end
        if (count_r > best_count_r) begin
          best_count_r <= count_r;
        end
        if (near_r && count_r > near_count_r) begin
          near_count_r <= count_r;
        end
      end
      if (state_r == ST_REFIT) begin
        pass_r <= PASS_FIRST;
      end
      if (state_r == ST_RECENTRE) begin
        pass_r <= PASS_SECOND;
      end
    end
  end

  // ===========================================================================
  // Residual lanes and sums
  // ===========================================================================
  logic       [1:0] lane_in_r;
  fit_entry_t       lane_entry [2];
  fit_sums_t        sums_r;
  logic             clear_sums;

  assign lane_entry[0] = ram_rdata[ENTRY_W-1:0];
  assign lane_entry[1] = ram_rdata[2*ENTRY_W-1:ENTRY_W];
  assign clear_sums    = state_r == ST_DRAW1 || state_r == ST_REFIT || state_r == ST_RECENTRE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      lane_in_r <= '0;
    end else begin
      lane_in_r[0] <= state_r == ST_EVAL;
      lane_in_r[1] <= state_r == ST_EVAL && !(eval_addr_r == last_word && usable_r[0]);
    end
  end

  tdbs_ego_sums u_sums (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_clear(clear_sums),
      .i_valid(lane_in_r),
      .i_entry(lane_entry),
      .i_ux   (ux_r),
      .i_uy   (uy_r),
      .i_tau  (tau_r),
      .o_sums (sums_r)
  );

  assign count_r = sums_r.count;

  // ===========================================================================
  // Evaluation address and drain
  // ===========================================================================
  logic [DRAIN_W-1:0] drain_r;

  always_ff @(posedge i_clk) begin
    if (clear_sums) begin
      eval_addr_r <= '0;
    end else if (state_r == ST_EVAL) begin
      eval_addr_r <= eval_addr_r + 1'b1;
    end
    if (state_r == ST_EVAL) begin
      drain_r <= DRAIN_W'(DRAIN);
    end else if (state_r == ST_DRAIN) begin
      drain_r <= drain_r - 1'b1;
    end
  end

  // ===========================================================================
  // Refit solve
  // ===========================================================================
  logic                    solve_done;
  logic                    solve_valid;
  logic signed [VEL_W-1:0] solve_vx;
  logic signed [VEL_W-1:0] solve_vy;
  logic                    solve_idle;

  tdbs_ego_solve u_solve (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_start (state_r == ST_SOLVE),
      .i_sums  (sums_r),
      .i_usable(pass_r == PASS_FIRST ? usable_r : '0),
      .o_done  (solve_done),
      .o_valid (solve_valid),
      .o_vx    (solve_vx),
      .o_vy    (solve_vy),
      .o_idle  (solve_idle)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt = ST_FILL;
        end
      end
      ST_FILL: begin
        if (i_fill_done) begin
          state_nxt = ST_TAIL;
        end
      end
      ST_TAIL: begin
        state_nxt = (usable_r < CNT_W'(2)) ? ST_FINISH : ST_DRAW1;
      end
      ST_DRAW1:      state_nxt = ST_DRAW2;
      ST_DRAW2:      state_nxt = ST_PICK;
      ST_PICK:       state_nxt = use_ref ? ST_HYPOTHESIS : ST_PAIR;
      ST_PAIR:       state_nxt = ST_READ_A;
      ST_READ_A:     state_nxt = ST_READ_B;
      ST_READ_B:     state_nxt = ST_CAPTURE;
      ST_CAPTURE:    state_nxt = ST_SOLVE_PAIR;
      ST_SOLVE_PAIR: state_nxt = ST_PAIR_WAIT;
      ST_PAIR_WAIT: begin
        if (pair_done) begin
          state_nxt = pair_valid ? ST_HYPOTHESIS : ST_NEXT;
        end
      end
      ST_HYPOTHESIS: state_nxt = ST_DISTANCE;
      ST_DISTANCE:   state_nxt = ST_TOLERANCE;
      ST_TOLERANCE:  state_nxt = ST_EVAL;
      ST_EVAL: begin
        if (eval_addr_r == last_word) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (drain_r == '0) begin
          state_nxt = (pass_r == PASS_CONSENSUS) ? ST_NEXT : ST_SOLVE;
        end
      end
      ST_NEXT: begin
        if (hyp_r == HYP_IDX_W'(HYPOTHESES - 1)) begin
          state_nxt = (best_count_r != '0 || count_r != '0) ? ST_REFIT : ST_FINISH;
        end else begin
          state_nxt = ST_DRAW1;
        end
      end
      ST_REFIT:      state_nxt = ST_TOLERANCE;
      ST_SOLVE:      state_nxt = ST_SOLVE_WAIT;
      ST_SOLVE_WAIT: begin
        if (solve_done) begin
          state_nxt = (pass_r == PASS_FIRST && solve_valid) ? ST_RECENTRE : ST_FINISH;
        end
      end
      ST_RECENTRE:   state_nxt = ST_TOLERANCE;
      default:       state_nxt = ST_IDLE;
    endcase
    if (i_flush) begin
      state_nxt = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fit_valid_r <= 1'b0;
      inliers_r   <= '0;
    end else if (state_r == ST_TAIL) begin
      fit_valid_r <= 1'b0;
      inliers_r   <= '0;
    end else if (state_r == ST_SOLVE_WAIT && solve_done) begin
      fit_valid_r <= solve_valid;
      inliers_r   <= sums_r.count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SOLVE_WAIT && solve_done) begin
      fit_vx_r <= solve_vx;
      fit_vy_r <= solve_vy;
    end
  end

  assign o_done    = state_r == ST_FINISH;
  assign o_valid   = fit_valid_r;
  assign o_vx      = fit_vx_r;
  assign o_vy      = fit_vy_r;
  assign o_inliers = inliers_r;
  assign o_usable  = usable_r;
  assign o_idle    = state_r == ST_IDLE && pair_idle && solve_idle;

  logic unused;
  assign unused = ^{pick2_r[DRAW_W-1:0], pick1_r[DRAW_W-1:0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_entries_while_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_entry_valid && !i_flush |-> state_r == ST_FILL);

  a_pair_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_READ_A |-> pick_a_r != pick_b_r && pick_a_r < usable_r
                   && pick_b_r < usable_r);

  a_list_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) usable_r <= CNT_W'(2 * WORDS));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_NEXT || state_r == ST_SOLVE |-> sums_r.count <= usable_r);
`endif

endmodule
