// =============================================================================
// tdbs_dbsm.sv : pass-2 DBS mapper
// =============================================================================

module tdbs_dbsm
  import tdbs_pkg::*;
  import tdbs_dbsm_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  ctx_t       [NUM_CTX-1:0] i_ctx,
    input  logic                     i_soft_reset,
    input  logic                     i_flush,
    input  logic                     i_p2_start_valid,
    input  logic       [  TAG_W-1:0] i_p2_start_tag,
    input  ego_t                     i_ego,
    output logic                     o_cm_ar_valid,
    input  logic                     i_cm_ar_ready,
    output dma_ar_t                  o_cm_ar,
    input  logic                     i_cm_r_valid,
    input  dma_r_t                   i_cm_r,
    output logic                     o_img_valid,
    input  logic                     i_img_ready,
    output img_beat_t                o_img,
    output logic                     o_list_valid,
    input  logic                     i_list_ready,
    output list_beat_t               o_list,
    output logic                     o_pt_valid,
    input  logic                     i_pt_ready,
    output polar_t                   o_pt,
    output logic                     o_p2_done_valid,
    output logic       [  TAG_W-1:0] o_p2_done_tag,
    output p2_stat_t                 o_p2_stat,
    output logic                     o_p2_done_err,
    output logic                     o_idle
);

  localparam int PT_DEPTH = 64;
  localparam int LIST_DEPTH = 64;
  localparam int PT_CNT_W = $clog2(PT_DEPTH + 1);
  localparam int PT_RAM_DEPTH = 128;
  localparam int PT_RAM_CNT_W = $clog2(PT_RAM_DEPTH + 1);
  localparam int LIST_CNT_W = $clog2(LIST_DEPTH + 1);
  localparam int STAT_W = 16;
  localparam int LIST_V_W = 16;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_CONST,
    ST_RUN,
    ST_FINISH
  } state_e;

  logic flush;
  logic flush_r;

  assign flush = i_flush || i_soft_reset;

  // The output streams and the done report see a flush a cycle late, so no
  // input reaches an output without a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= flush;
    end
  end

  // ===========================================================================
  // Frame capture
  // ===========================================================================
  state_e                   state_r;
  state_e                   state_nxt;
  frame_const_t             const_r;
  logic         [TAG_W-1:0] tag_r;
  logic         [     15:0] seq_r;
  logic         [VEL_W-1:0] speed_r;
  logic                     div_issued_r;
  logic                     div_issued_nxt;

  logic                     start;
  ctx_t                     start_ctx;

  always_comb begin
    start     = state_r == ST_IDLE && i_p2_start_valid && !flush;
    start_ctx = i_ctx[i_p2_start_tag];
  end

  // ===========================================================================
  // Reciprocal of the speed, once a frame
  // ===========================================================================
  logic               div_in_ready;
  logic               div_out_valid;
  logic [RECIP_W-1:0] div_quotient;
  logic               div_zero;
  logic               div_request;
  logic               band_settled;

  assign div_request = state_r == ST_CONST && !div_issued_r;

  tdbs_div_iter #(
      .NUM_W(1),
      .DEN_W(VEL_W),
      .QUO_W(RECIP_W),
      .FRAC (40)
  ) u_recip (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (div_request),
      .o_ready   (div_in_ready),
      .i_num     (1'b1),
      .i_den     (speed_r),
      .o_valid   (div_out_valid),
      .i_ready   (band_settled),
      .o_quo     (div_quotient),
      .o_div_zero(div_zero)
  );

  logic div_done;

  assign div_done = state_r == ST_CONST && div_issued_r && div_out_valid && band_settled;

  // ===========================================================================
  // Cell-map reader
  // ===========================================================================
  logic      cell_valid;
  logic      cell_take;
  map_cell_t head;
  logic      reader_err;
  logic      reader_busy;

  tdbs_dbsm_reader u_reader (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (flush),
      .i_start     (start),
      .i_base      (start_ctx.cfg.cmap_base),
      .i_log2_nr   (start_ctx.log2_nr),
      .i_log2_nd   (start_ctx.log2_nd),
      .o_ar_valid  (o_cm_ar_valid),
      .i_ar_ready  (i_cm_ar_ready),
      .o_ar        (o_cm_ar),
      .i_r_valid   (i_cm_r_valid),
      .i_r         (i_cm_r),
      .o_cell_valid(cell_valid),
      .i_cell_ready(cell_take),
      .o_cell      (head),
      .o_err       (reader_err),
      .o_busy      (reader_busy)
  );

  // ===========================================================================
  // Admission
  // ===========================================================================
  // A head enters the fixed-latency pipeline only with a polar slot, a list
  // slot when it may be listed (and one more for the terminator) and, at the
  // start of a row, a free row buffer. Nothing after this point stalls.
  logic [  PT_CNT_W-1:0] pt_reserved_r;
  logic [  PT_CNT_W-1:0] pt_reserved_nxt;
  logic [LIST_CNT_W-1:0] list_reserved_r;
  logic [LIST_CNT_W-1:0] list_reserved_nxt;
  logic                  all_admitted_r;
  logic                  all_admitted_nxt;

  logic [           1:0] row_free;
  logic [           1:0] list_need;
  logic                  pt_room;
  logic                  list_room;
  logic                  row_room;
  logic                  row_claim;

  always_comb begin
    list_need = 2'(head.word.det) + 2'(head.frame_last);
    pt_room = pt_reserved_r < PT_CNT_W'(PT_DEPTH);
    list_room = (LIST_CNT_W + 1)'(list_reserved_r) + (LIST_CNT_W + 1)'(list_need) <=
        (LIST_CNT_W + 1)'(LIST_DEPTH);
    row_room = head.dop != '0 || row_free[head.range_bin[0]];
    cell_take = state_r == ST_RUN && !all_admitted_r && cell_valid && pt_room && list_room &&
        row_room && !flush;
    row_claim = cell_take && head.dop == '0;
  end

  // ===========================================================================
  // Datapath
  // ===========================================================================
  logic                   asin_in_valid;
  logic signed [XC_W-1:0] asin_in_xc;
  asin_side_t             asin_in_side;
  logic                   asin_out_valid;
  logic signed [ Z_W-1:0] asin_out_angle;
  asin_side_t             asin_out_side;
  logic                   mapped_valid;
  mapped_t                mapped;
  logic                   splat_valid;
  splat_t                 splat;

  tdbs_dbsm_unwrap u_unwrap (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_const(const_r),
      .i_valid(cell_take),
      .i_cell (head),
      .o_valid(asin_in_valid),
      .o_xc   (asin_in_xc),
      .o_side (asin_in_side)
  );

  tdbs_dbsm_asin #(
      .SIDE_W($bits(asin_side_t))
  ) u_asin (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_valid(asin_in_valid),
      .i_xc   (asin_in_xc),
      .i_side (asin_in_side),
      .o_valid(asin_out_valid),
      .o_angle(asin_out_angle),
      .o_side (asin_out_side)
  );

  tdbs_dbsm_classify u_classify (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_const(const_r),
      .i_valid(asin_out_valid),
      .i_angle(asin_out_angle),
      .i_side (asin_out_side),
      .o_valid(mapped_valid),
      .o_cell (mapped)
  );

  tdbs_dbsm_splat u_splat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_valid(mapped_valid),
      .i_cell (mapped),
      .o_valid(splat_valid),
      .o_splat(splat)
  );

  logic rowbuf_busy;

  tdbs_dbsm_rowbuf u_rowbuf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (flush),
      .i_start       (start),
      .i_tag         (i_p2_start_tag),
      .i_log2_nr     (start_ctx.log2_nr),
      .i_claim       (row_claim),
      .i_claim_buffer(head.range_bin[0]),
      .o_free        (row_free),
      .i_splat_valid (splat_valid),
      .i_splat       (splat),
      .o_img_valid   (o_img_valid),
      .i_img_ready   (i_img_ready),
      .o_img         (o_img),
      .o_busy        (rowbuf_busy)
  );

  // ===========================================================================
  // Polar cells to the grid
  // ===========================================================================
  polar_t                    pt_in;
  logic                      pt_in_ready;
  logic                      pt_out_valid;
  logic   [PT_RAM_CNT_W-1:0] pt_count;

  always_comb begin
    pt_in.tag       = tag_r;
    pt_in.range_bin = mapped.range_bin;
    pt_in.azimuth   = mapped.azimuth;
    pt_in.power     = mapped.power;
    pt_in.last      = mapped.frame_last;
  end

  // The queue is one 128 x 64 register file deep, because the RAM wrapper
  // keeps arrays of up to 4,096 bits in flops. Admission still reserves at
  // most PT_DEPTH entries, so it never holds more than half its depth.
  tdbs_fifo_ram #(
      .WIDTH($bits(polar_t)),
      .DEPTH(PT_RAM_DEPTH)
  ) u_pt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mapped_valid && !flush),
      .o_ready(pt_in_ready),
      .i_data (pt_in),
      .o_valid(pt_out_valid),
      .i_ready(i_pt_ready || flush_r),
      .o_data (o_pt),
      .o_count(pt_count)
  );

  assign o_pt_valid = pt_out_valid && !flush_r;

  // ===========================================================================
  // Target list
  // ===========================================================================
  list_item_t                   item_in;
  list_item_t                   item_out;
  logic                         item_push;
  logic                         item_in_ready;
  logic                         item_out_valid;
  logic        [LIST_CNT_W-1:0] item_count;
  logic                         term_pending_r;
  logic signed [      VR_W-1:0] v_r_rounded;
  logic signed [  LIST_V_W-1:0] v_r_list;

  always_comb begin
    v_r_rounded = (mapped.v_r + VR_W'(128)) >>> 8;
    if (v_r_rounded > VR_W'(2 ** (LIST_V_W - 1) - 1)) begin
      v_r_list = LIST_V_W'(2 ** (LIST_V_W - 1) - 1);
    end else if (v_r_rounded < -VR_W'(2 ** (LIST_V_W - 1))) begin
      v_r_list = LIST_V_W'(-(2 ** (LIST_V_W - 1)));
    end else begin
      v_r_list = LIST_V_W'(v_r_rounded);
    end

    if (term_pending_r) begin
      item_in = '0;
    end else begin
      item_in.entry = 1'b1;
      item_in.range_bin = mapped.range_bin;
      item_in.dop = mapped.dop;
      item_in.v_r = v_r_list;
      item_in.azimuth = mapped.azimuth;
      item_in.power = mapped.power;
      item_in.sine = mapped.sine;
      item_in.flags = {
        mapped.alias_k == -2'sd1,
        mapped.alias_k == 2'sd1,
        mapped.dbs,
        mapped.conf,
        mapped.unclassified,
        mapped.mover
      };
    end
    item_push = !flush && (term_pending_r || (mapped_valid && mapped.listed));
  end

  tdbs_fifo_ram #(
      .WIDTH($bits(list_item_t)),
      .DEPTH(LIST_DEPTH)
  ) u_list (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(item_push),
      .o_ready(item_in_ready),
      .i_data (item_in),
      .o_valid(item_out_valid),
      .i_ready(i_list_ready || flush_r),
      .o_data (item_out),
      .o_count(item_count)
  );

  always_comb begin
    o_list_valid = item_out_valid && !flush_r;
    o_list.tag   = tag_r;
    o_list.entry = item_out.entry;
    o_list.last  = !item_out.entry;
    o_list.data  = '0;
    if (item_out.entry) begin
      o_list.data[15:0]    = 16'(item_out.range_bin);
      o_list.data[31:16]   = 16'(item_out.dop);
      o_list.data[47:32]   = item_out.v_r;
      o_list.data[63:48]   = item_out.azimuth;
      o_list.data[79:64]   = item_out.power;
      o_list.data[95:80]   = 16'(item_out.sine);
      o_list.data[103:96]  = 8'(item_out.flags);
      o_list.data[127:112] = seq_r[15:0];
    end
  end

  // ===========================================================================
  // Frame progress
  // ===========================================================================
  logic              pt_last_done_r;
  logic              list_last_done_r;
  logic              img_last_done_r;
  logic              mapped_last_r;
  logic [STAT_W-1:0] list_cells_r;
  logic [STAT_W-1:0] dbs_cells_r;
  logic              pt_pop;
  logic              list_pop;
  logic              list_release;
  logic              frame_done;
  logic              done_r;

  always_comb begin
    pt_pop = o_pt_valid && i_pt_ready;
    list_pop = o_list_valid && i_list_ready;
    list_release = mapped_valid && mapped.reserved && !mapped.listed;
    frame_done   = state_r == ST_FINISH && pt_last_done_r && list_last_done_r && img_last_done_r &&
        !reader_busy;

    pt_reserved_nxt = pt_reserved_r + PT_CNT_W'(cell_take) - PT_CNT_W'(pt_pop);
    list_reserved_nxt = list_reserved_r + LIST_CNT_W'(cell_take ? list_need : 2'd0) -
        LIST_CNT_W'(list_pop) - LIST_CNT_W'(list_release);
    all_admitted_nxt = all_admitted_r || (cell_take && head.frame_last);

    div_issued_nxt = div_issued_r;
    if (div_request && div_in_ready) begin
      div_issued_nxt = 1'b1;
    end

    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (start) begin
          state_nxt = ST_CONST;
        end
      end
      ST_CONST: begin
        if (div_done) begin
          state_nxt = ST_RUN;
        end
      end
      ST_RUN: begin
        if (mapped_last_r) begin
          state_nxt = ST_FINISH;
        end
      end
      default: begin
        if (frame_done) begin
          state_nxt = ST_IDLE;
        end
      end
    endcase

    if (start) begin
      all_admitted_nxt = 1'b0;
      div_issued_nxt   = 1'b0;
    end
    if (flush) begin
      state_nxt         = ST_IDLE;
      pt_reserved_nxt   = '0;
      list_reserved_nxt = '0;
      all_admitted_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= ST_IDLE;
      div_issued_r     <= 1'b0;
      pt_reserved_r    <= '0;
      list_reserved_r  <= '0;
      all_admitted_r   <= 1'b0;
      term_pending_r   <= 1'b0;
      mapped_last_r    <= 1'b0;
      pt_last_done_r   <= 1'b0;
      list_last_done_r <= 1'b0;
      img_last_done_r  <= 1'b0;
      list_cells_r     <= '0;
      dbs_cells_r      <= '0;
      done_r           <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      done_r          <= frame_done && !flush;
      div_issued_r    <= div_issued_nxt;
      pt_reserved_r   <= pt_reserved_nxt;
      list_reserved_r <= list_reserved_nxt;
      all_admitted_r  <= all_admitted_nxt;
      term_pending_r  <= !flush && mapped_valid && mapped.frame_last;
      if (start) begin
        mapped_last_r    <= 1'b0;
        pt_last_done_r   <= 1'b0;
        list_last_done_r <= 1'b0;
        img_last_done_r  <= 1'b0;
        list_cells_r     <= '0;
        dbs_cells_r      <= '0;
      end else begin
        if (mapped_valid && mapped.frame_last) begin
          mapped_last_r <= 1'b1;
        end
        if (pt_pop && o_pt.last) begin
          pt_last_done_r <= 1'b1;
        end
        if (list_pop && o_list.last) begin
          list_last_done_r <= 1'b1;
        end
        if (o_img_valid && i_img_ready && o_img.last) begin
          img_last_done_r <= 1'b1;
        end
        if (mapped_valid && mapped.listed && list_cells_r != '1) begin
          list_cells_r <= list_cells_r + 1'b1;
        end
        if (mapped_valid && mapped.dbs && dbs_cells_r != '1) begin
          dbs_cells_r <= dbs_cells_r + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Frame constants
  // ===========================================================================
  localparam int BAND_ATOL_W = $clog2(BAND_ATOL_MAX + 1);
  localparam int ANGLE_PROD_W = BAND_ATOL_W + 16;
  localparam int HALF_PROD_W = VEL_W - 8 + BAND_ANGLE_W;
  localparam int BAND_SETTLE = 5;
  localparam int BAND_WAIT_W = $clog2(BAND_SETTLE + 1);

  logic signed [       V10_W-1:0] vx_rounded;
  logic        [      ATOL_W-1:0] atol_base;
  logic        [      ATOL_W-1:0] atol_scaled;
  logic signed [       V10_W-1:0] vy_rounded;
  logic        [ BAND_ATOL_W-1:0] band_atol_r;
  logic        [ANGLE_PROD_W-1:0] angle_prod_r;
  logic        [ HALF_PROD_W-1:0] half_prod_r;
  logic        [ BAND_WAIT_W-1:0] band_wait_r;

  always_comb begin
    vx_rounded = V10_W'(((V10_W + 6)'(i_ego.vx) + (V10_W + 6)'(32)) >>> 6);
    vy_rounded = V10_W'(((V10_W + 6)'(i_ego.vy) + (V10_W + 6)'(32)) >>> 6);

    // angle gate widened for the smaller arrays
    atol_base  = ATOL_W'(start_ctx.cfg.dbs_atol);
    case (start_ctx.cfg.n_tx)
      NTX_W'(1): atol_scaled = atol_base + (atol_base << 1);
      NTX_W'(2): atol_scaled = atol_base + (atol_base >> 1);
      default:   atol_scaled = atol_base;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      tag_r            <= i_p2_start_tag;
      seq_r            <= start_ctx.seq[15:0];
      speed_r          <= i_ego.speed;
      const_r.tag      <= i_p2_start_tag;
      const_r.log2_nd  <= start_ctx.log2_nd;
      const_r.n_tx     <= start_ctx.cfg.n_tx;
      const_r.vel_span <= start_ctx.cfg.vel_span;
      const_r.vx10     <= vx_rounded;
      const_r.vy10     <= vy_rounded;
      const_r.heading  <= i_ego.heading;
      const_r.good     <= i_ego.good;
      const_r.in_range <= i_ego.in_range;
      const_r.vtol     <= {start_ctx.cfg.dbs_vtol, 8'b0};
      const_r.atol     <= atol_scaled;
      const_r.xlim     <= XC_W'(1 << 22) + {1'b0, start_ctx.cfg.dbs_xtol, 7'b0};
    end
    if (div_done) begin
      const_r.recip <= div_quotient;
    end

    // stationary band R and H
    band_atol_r <= const_r.atol > ATOL_W'(BAND_ATOL_MAX) ? BAND_ATOL_W'(BAND_ATOL_MAX) :
        BAND_ATOL_W'(const_r.atol);
    angle_prod_r <= band_atol_r * ANGLE_PROD_W'(TWO_PI_Q13);
    const_r.band_angle <= BAND_ANGLE_W'((angle_prod_r + ANGLE_PROD_W'(4096)) >> 13);
    half_prod_r <= speed_r[VEL_W-1:8] * const_r.band_angle;
    const_r.band_half <= BAND_HALF_W'((half_prod_r + HALF_PROD_W'(65536)) >> 17);
  end

  // R and H are recomputed every cycle from the captured inputs and settle
  // BAND_SETTLE cycles after the start. The reciprocal is held until then,
  // because a zero or overflowing divide finishes sooner.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_wait_r <= '0;
    end else if (start) begin
      band_wait_r <= BAND_WAIT_W'(BAND_SETTLE);
    end else if (band_wait_r != '0) begin
      band_wait_r <= band_wait_r - 1'b1;
    end
  end

  assign band_settled = band_wait_r == '0;

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_p2_done_valid = done_r;
  assign o_p2_done_tag = tag_r;
  assign o_p2_done_err = reader_err;
  assign o_p2_stat.tag = tag_r;
  assign o_p2_stat.list_count = list_cells_r;
  assign o_p2_stat.list_over = '0;
  assign o_p2_stat.dbs_cells = dbs_cells_r;

  assign o_idle = state_r == ST_IDLE && !reader_busy && !rowbuf_busy && pt_count == '0 &&
      item_count == '0 && pt_reserved_r == '0 && list_reserved_r == '0 && div_in_ready;

  logic unused;
  assign unused = ^{div_zero, pt_in_ready, item_in_ready, i_ego.tag, i_ego.health, start_ctx};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_p2_start_valid && !flush |-> state_r == ST_IDLE);

  a_pt_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mapped_valid && !flush |-> pt_in_ready);

  a_list_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) item_push |-> item_in_ready);

  a_pt_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pt_count <= PT_RAM_CNT_W'(PT_DEPTH));

  a_pt_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pt_valid && !i_pt_ready && !flush_r |=> flush_r || (o_pt_valid && $stable(
      o_pt
  )));

  a_list_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_list_valid && !i_list_ready && !flush_r |=> flush_r || (o_list_valid && $stable(
      o_list
  )));

  a_img_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_img_valid && !i_img_ready && !flush_r |=> flush_r || (o_img_valid && $stable(
      o_img
  )));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_p2_done_valid |=> !o_p2_done_valid);

  a_band_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_RUN |-> band_settled);
`endif

endmodule
