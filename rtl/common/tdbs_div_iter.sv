// =============================================================================
// tdbs_div_iter.sv : iterative restoring divider, one bit a cycle
// =============================================================================

// o_quo = floor(i_num * 2^FRAC / i_den). A zero divisor or a quotient that
// does not fit in QUO_W bits returns all ones.
module tdbs_div_iter #(
    parameter int unsigned NUM_W = 32,
    parameter int unsigned DEN_W = 32,
    parameter int unsigned QUO_W = 32,
    parameter int unsigned FRAC  = 0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [QUO_W-1:0] o_quo,
    output logic             o_div_zero
);

  // Dividend bits above the quotient are checked once for overflow and then
  // seed the partial remainder.
  localparam int unsigned DIVIDEND_W = NUM_W + FRAC;
  localparam int unsigned HI_W = (DIVIDEND_W > QUO_W) ? DIVIDEND_W - QUO_W : 1;
  localparam int unsigned PAD_W = QUO_W + HI_W;
  localparam int unsigned CMP_W = (HI_W > DEN_W) ? HI_W : DEN_W;
  localparam int unsigned STEP_W = (QUO_W > 1) ? $clog2(QUO_W) : 1;
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(QUO_W - 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_CHECK,
    ST_RUN,
    ST_DONE
  } state_e;

  // ===========================================================================
  // State
  // ===========================================================================
  state_e              state_r;
  state_e              state_nxt;
  logic   [STEP_W-1:0] step_r;
  logic   [STEP_W-1:0] step_nxt;
  logic                div_zero_r;
  logic                div_zero_nxt;
  logic   [ DEN_W-1:0] den_r;
  logic   [ DEN_W-1:0] den_nxt;
  logic   [  HI_W-1:0] hi_r;
  logic   [  HI_W-1:0] hi_nxt;
  logic   [ DEN_W-1:0] rem_r;
  logic   [ DEN_W-1:0] rem_nxt;
  logic   [ QUO_W-1:0] shift_r;
  logic   [ QUO_W-1:0] shift_nxt;

  logic   [ PAD_W-1:0] dividend;
  logic                overflow;
  logic   [   DEN_W:0] rem_shift;
  logic   [   DEN_W:0] trial;
  logic                quo_bit;

  // ===========================================================================
  // Next state
  // ===========================================================================
  always_comb begin
    dividend     = PAD_W'(i_num) << FRAC;
    overflow     = CMP_W'(hi_r) >= CMP_W'(den_r);
    rem_shift    = {rem_r, shift_r[QUO_W-1]};
    trial        = rem_shift - {1'b0, den_r};
    quo_bit      = !trial[DEN_W];

    state_nxt    = state_r;
    step_nxt     = step_r;
    div_zero_nxt = div_zero_r;
    den_nxt      = den_r;
    hi_nxt       = hi_r;
    rem_nxt      = rem_r;
    shift_nxt    = shift_r;

    case (state_r)
      ST_IDLE: begin
        if (i_valid) begin
          den_nxt   = i_den;
          hi_nxt    = dividend[PAD_W-1:QUO_W];
          shift_nxt = dividend[QUO_W-1:0];
          state_nxt = ST_CHECK;
        end
      end

      ST_CHECK: begin
        div_zero_nxt = den_r == '0;
        rem_nxt      = DEN_W'(hi_r);
        step_nxt     = '0;
        if (overflow) begin
          // den_r == 0 also lands here
          shift_nxt = '1;
          state_nxt = ST_DONE;
        end else begin
          state_nxt = ST_RUN;
        end
      end

      ST_RUN: begin
        rem_nxt   = quo_bit ? trial[DEN_W-1:0] : rem_shift[DEN_W-1:0];
        shift_nxt = QUO_W'({shift_r, quo_bit});
        step_nxt  = step_r + 1'b1;
        if (step_r == LAST_STEP) begin
          state_nxt = ST_DONE;
        end
      end

      default: begin
        if (i_ready) begin
          state_nxt = ST_IDLE;
        end
      end
    endcase
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      step_r     <= '0;
      div_zero_r <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      step_r     <= step_nxt;
      div_zero_r <= div_zero_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    den_r   <= den_nxt;
    hi_r    <= hi_nxt;
    rem_r   <= rem_nxt;
    shift_r <= shift_nxt;
  end

  assign o_ready    = state_r == ST_IDLE;
  assign o_valid    = state_r == ST_DONE;
  assign o_quo      = shift_r;
  assign o_div_zero = div_zero_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_quo
  ) && $stable(
      o_div_zero
  ));

  a_div_zero_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_div_zero |-> &o_quo);

  a_run_remainder_below_den :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_RUN |-> rem_r < den_r);

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && o_ready |=> ##[1:QUO_W+1] o_valid);
`endif

endmodule
