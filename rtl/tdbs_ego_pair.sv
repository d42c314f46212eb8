// =============================================================================
// tdbs_ego_pair.sv : velocity hypothesis solved from two fit entries
// =============================================================================

module tdbs_ego_pair
  import tdbs_ego_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  logic                  i_start,
    input  fit_entry_t            i_entry_a,
    input  fit_entry_t            i_entry_b,
    output logic                  o_done,
    output logic                  o_valid,
    output logic signed [U_W-1:0] o_ux,
    output logic signed [U_W-1:0] o_uy,
    output logic                  o_idle
);

  localparam int PAIR_W = COS_W + SIG_W + 1;
  localparam int WS_W = W_W + SIG_W;
  localparam int WC_W = W_W + COS_W + 1;
  localparam int D_W = PAIR_W + 1;
  localparam int N_W = 33;
  localparam int NUM_W = 31;
  localparam int DEN_W = 26;
  localparam int QUO_W = 15;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PRODUCT,
    ST_COMBINE,
    ST_DIVIDE,
    ST_DIVIDE_WAIT,
    ST_SIGN
  } state_e;

  state_e                   state_r;
  state_e                   state_nxt;

  // ===========================================================================
  // Products and determinant
  // ===========================================================================
  fit_entry_t               entry_a_r;
  fit_entry_t               entry_b_r;
  logic signed [PAIR_W-1:0] cs_ab_r;
  logic signed [PAIR_W-1:0] cs_ba_r;
  logic signed [  WS_W-1:0] ws_ba_r;
  logic signed [  WS_W-1:0] ws_ab_r;
  logic signed [  WC_W-1:0] wc_ab_r;
  logic signed [  WC_W-1:0] wc_ba_r;
  logic signed [   D_W-1:0] det_r;
  logic signed [   N_W-1:0] num_x_r;
  logic signed [   N_W-1:0] num_y_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      entry_a_r <= i_entry_a;
      entry_b_r <= i_entry_b;
    end

    // c_a s_b, s_a c_b, w_b s_a, w_a s_b, w_a c_b, w_b c_a
    if (state_r == ST_PRODUCT) begin
      cs_ab_r <= $signed({1'b0, entry_a_r.c}) * entry_b_r.s;
      cs_ba_r <= entry_a_r.s * $signed({1'b0, entry_b_r.c});
      ws_ba_r <= entry_b_r.w * entry_a_r.s;
      ws_ab_r <= entry_a_r.w * entry_b_r.s;
      wc_ab_r <= entry_a_r.w * $signed({1'b0, entry_b_r.c});
      wc_ba_r <= entry_b_r.w * $signed({1'b0, entry_a_r.c});
    end

    if (state_r == ST_COMBINE) begin
      det_r   <= D_W'(cs_ab_r) - D_W'(cs_ba_r);
      num_x_r <= (N_W'(ws_ba_r) - N_W'(ws_ab_r)) <<< 5;
      num_y_r <= N_W'(wc_ab_r) - N_W'(wc_ba_r);
    end
  end

  // ===========================================================================
  // Dividers
  // ===========================================================================
  logic             det_ok;
  logic [DEN_W-1:0] det_mag;
  logic [NUM_W-1:0] num_mag    [2];
  logic             div_start;
  logic [      1:0] div_ready;
  logic [      1:0] div_valid;
  logic [      1:0] div_zero;
  logic [QUO_W-1:0] quotient   [2];
  logic [QUO_W-1:0] quo_r      [2];
  logic [      1:0] div_seen_r;

  assign det_mag    = det_r[D_W-1] ? DEN_W'(-det_r) : DEN_W'(det_r);
  assign det_ok     = det_mag >= DEN_W'(DET_MIN);
  assign num_mag[0] = num_x_r[N_W-1] ? NUM_W'(-num_x_r) : NUM_W'(num_x_r);
  assign num_mag[1] = num_y_r[N_W-1] ? NUM_W'(-num_y_r) : NUM_W'(num_y_r);
  assign div_start  = state_r == ST_DIVIDE && det_ok && !i_flush;

  for (genvar d = 0; d < 2; d++) begin : g_div
    tdbs_div_iter #(
        .NUM_W(NUM_W),
        .DEN_W(DEN_W),
        .QUO_W(QUO_W),
        .FRAC (10)
    ) u_div (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (div_start),
        .o_ready   (div_ready[d]),
        .i_num     (num_mag[d]),
        .i_den     (det_mag),
        .o_valid   (div_valid[d]),
        .i_ready   (1'b1),
        .o_quo     (quotient[d]),
        .o_div_zero(div_zero[d])
    );

    always_ff @(posedge i_clk) begin
      if (div_valid[d]) begin
        quo_r[d] <= quotient[d];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_seen_r <= '0;
    end else if (div_start || i_flush) begin
      div_seen_r <= '0;
    end else begin
      div_seen_r <= div_seen_r | div_valid;
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt = ST_PRODUCT;
        end
      end
      ST_PRODUCT: state_nxt = ST_COMBINE;
      ST_COMBINE: state_nxt = ST_DIVIDE;
      ST_DIVIDE: begin
        state_nxt = det_ok ? ST_DIVIDE_WAIT : ST_IDLE;
      end
      ST_DIVIDE_WAIT: begin
        if (&div_seen_r) begin
          state_nxt = ST_SIGN;
        end
      end
      default: state_nxt = ST_IDLE;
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
  // A quotient of all ones is the divider's overflow and the first rejected
  // value, so it rejects the pair like a small determinant.
  logic signed [U_W-1:0] ux_r;
  logic signed [U_W-1:0] uy_r;
  logic                  valid_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DIVIDE) begin
      valid_r <= 1'b0;
    end
    if (state_r == ST_SIGN) begin
      valid_r <= !(&quo_r[0]) && !(&quo_r[1]);
      ux_r    <= (num_x_r[N_W-1] != det_r[D_W-1]) ? -U_W'(quo_r[0]) : U_W'(quo_r[0]);
      uy_r    <= (num_y_r[N_W-1] != det_r[D_W-1]) ? -U_W'(quo_r[1]) : U_W'(quo_r[1]);
    end
  end

  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= !i_flush && (state_r == ST_SIGN || (state_r == ST_DIVIDE && !det_ok));
    end
  end

  assign o_done  = done_r;
  assign o_valid = valid_r;
  assign o_ux    = ux_r;
  assign o_uy    = uy_r;
  assign o_idle  = state_r == ST_IDLE && (&div_ready);

  logic unused;
  assign unused = ^div_zero;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_divider_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> &div_ready);
`endif

endmodule
