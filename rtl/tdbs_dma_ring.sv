// =============================================================================
// tdbs_dma_ring.sv : descriptor claim and record write-back
// =============================================================================

module tdbs_dma_ring
  import tdbs_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_soft_reset,
    input  logic          [AXI_ADDR_W-1:0] i_ring_base,
    // Claim requests from ctl
    input  logic                           i_claim_valid,
    input  logic          [     TAG_W-1:0] i_claim_tag,
    input  logic          [RING_IDX_W-1:0] i_claim_index,
    output logic                           o_claim_done_valid,
    output logic          [     TAG_W-1:0] o_claim_done_tag,
    output claim_status_e                  o_claim_status,
    // Descriptor read client
    output logic                           o_ar_valid,
    input  logic                           i_ar_ready,
    output dma_ar_t                        o_ar,
    input  logic                           i_r_valid,
    // Descriptor reads use one ID, so the slot field is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  dma_r_t                         i_r,
    // verilator lint_on UNUSEDSIGNAL
    // Claimed buffers to the output writers
    output logic                           o_desc_wr_valid,
    output logic          [     TAG_W-1:0] o_desc_wr_tag,
    output logic          [AXI_ADDR_W-1:0] o_desc_img,
    output logic          [AXI_ADDR_W-1:0] o_desc_grid,
    output logic          [AXI_ADDR_W-1:0] o_desc_list,
    output logic          [LIST_CAP_W-1:0] o_desc_cap,
    // Record requests from ctl
    input  logic                           i_rec_valid,
    output logic                           o_rec_ready,
    input  logic          [RING_IDX_W-1:0] i_rec_index,
    input  record_t                        i_rec,
    output logic                           o_rec_done_valid,
    output logic                           o_rec_done_err,
    // Record write client
    output logic                           o_aw_valid,
    input  logic                           i_aw_ready,
    output dma_aw_t                        o_aw,
    output logic                           o_w_valid,
    input  logic                           i_w_ready,
    output dma_w_t                         o_w,
    input  logic                           i_b_valid,
    // SLVERR and DECERR both count as errors
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [           1:0] i_b_resp,
    // verilator lint_on UNUSEDSIGNAL
    // Status
    output logic                           o_idle
);

  localparam int DESC_READ_BEATS = 3;
  localparam int BODY_BEATS = 4;
  localparam int BODY_OFFSET = 64;
  localparam int CLAIM_REQ_W = TAG_W + RING_IDX_W;
  localparam int CLAIM_CNT_W = $clog2(NUM_CTX + 1);

  // ===========================================================================
  // Claim queue
  // ===========================================================================
  typedef enum logic [1:0] {
    CLAIM_IDLE,
    CLAIM_ADDR,
    CLAIM_DATA,
    CLAIM_RESP
  } claim_state_e;

  claim_state_e                   claim_state_r;
  claim_state_e                   claim_state_nxt;
  logic                           req_valid;
  logic                           req_take;
  logic         [CLAIM_REQ_W-1:0] req_data;
  logic         [      TAG_W-1:0] req_tag;
  logic         [ RING_IDX_W-1:0] req_index;
  logic         [            1:0] beat_count_r;
  logic                           read_err_r;
  logic                           own_r;
  logic         [ AXI_ADDR_W-1:0] img_addr_r;
  logic         [ AXI_ADDR_W-1:0] grid_addr_r;
  logic         [ AXI_ADDR_W-1:0] list_addr_r;
  logic         [ LIST_CAP_W-1:0] cap_r;
  logic                           misaligned;
  logic         [CLAIM_CNT_W-1:0] req_count;
  logic         [CLAIM_CNT_W-1:0] stale_r;
  logic         [CLAIM_CNT_W-1:0] stale_nxt;
  logic                           claim_abandon;

  // The queue's ready is low in the first cycle after reset, so a claim is
  // registered before it is queued. A claim made during a soft reset is ignored.
  logic                           claim_in_valid_r;
  logic         [CLAIM_REQ_W-1:0] claim_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_in_valid_r <= 1'b0;
    end else begin
      claim_in_valid_r <= i_claim_valid && !i_soft_reset;
    end
  end

  always_ff @(posedge i_clk) begin
    claim_in_r <= {i_claim_tag, i_claim_index};
  end

  tdbs_fifo #(
      .WIDTH(CLAIM_REQ_W),
      .DEPTH(NUM_CTX)
  ) u_claim_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(claim_in_valid_r),
      .o_ready(),
      .i_data (claim_in_r),
      .o_valid(req_valid),
      .i_ready(req_take),
      .o_data (req_data),
      .o_count(req_count)
  );

  assign req_tag = req_data[CLAIM_REQ_W-1-:TAG_W];
  assign req_index = req_data[RING_IDX_W-1:0];

  // Claims queued or in progress at a soft reset are abandoned. A soft reset
  // whose drain expires can fall before they have left, so they are counted
  // and dropped until the last has gone, and a late descriptor read answers
  // nothing and lets no queued claim read.
  assign claim_abandon = i_soft_reset || (stale_r != '0);
  assign req_take = (claim_state_r == CLAIM_RESP) || (claim_state_r == CLAIM_IDLE && claim_abandon);

  always_comb begin
    stale_nxt = stale_r - CLAIM_CNT_W'(req_take && req_valid && (stale_r != '0));
    if (i_soft_reset) begin
      stale_nxt = req_count + CLAIM_CNT_W'(claim_in_valid_r) - CLAIM_CNT_W'(req_take && req_valid);
    end
  end

  assign o_ar_valid = (claim_state_r == CLAIM_ADDR);
  assign o_ar.addr  = i_ring_base + AXI_ADDR_W'({req_index, 7'd0});
  assign o_ar.len   = BEAT_LEN_W'(DESC_READ_BEATS - 1);
  assign o_ar.slot  = '0;

  always_comb begin
    claim_state_nxt = claim_state_r;
    case (claim_state_r)
      CLAIM_IDLE: if (req_valid && !claim_abandon) claim_state_nxt = CLAIM_ADDR;
      CLAIM_ADDR: if (i_ar_ready) claim_state_nxt = CLAIM_DATA;
      CLAIM_DATA: if (i_r_valid && i_r.last) claim_state_nxt = CLAIM_RESP;
      default:    claim_state_nxt = CLAIM_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_state_r <= CLAIM_IDLE;
      stale_r       <= '0;
      beat_count_r  <= '0;
      read_err_r    <= 1'b0;
    end else begin
      claim_state_r <= claim_state_nxt;
      stale_r       <= stale_nxt;
      if (claim_state_r == CLAIM_ADDR) begin
        beat_count_r <= '0;
        read_err_r   <= 1'b0;
      end else if (claim_state_r == CLAIM_DATA && i_r_valid) begin
        beat_count_r <= beat_count_r + 1'b1;
        if (i_r.err) read_err_r <= 1'b1;
      end
    end
  end

  // Descriptor bytes 0-3 own word, 8-15 image, 16-23 grid, 24-31 list, 32-35 capacity
  always_ff @(posedge i_clk) begin
    if (claim_state_r == CLAIM_DATA && i_r_valid) begin
      case (beat_count_r)
        2'd0: begin
          own_r      <= i_r.data[0];
          img_addr_r <= i_r.data[64+:AXI_ADDR_W];
        end
        2'd1: begin
          grid_addr_r <= i_r.data[0+:AXI_ADDR_W];
          list_addr_r <= i_r.data[64+:AXI_ADDR_W];
        end
        default: cap_r <= i_r.data[LIST_CAP_W-1:0];
      endcase
    end
  end

  assign misaligned = (img_addr_r[7:0] != '0) || (grid_addr_r[7:0] != '0) || (list_addr_r[7:0] != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_claim_done_valid <= 1'b0;
      o_desc_wr_valid    <= 1'b0;
    end else begin
      o_claim_done_valid <= (claim_state_r == CLAIM_RESP) && !claim_abandon;
      o_desc_wr_valid    <= (claim_state_r == CLAIM_RESP) && !claim_abandon && !read_err_r && own_r &&
          !misaligned;
    end
  end

  always_ff @(posedge i_clk) begin
    if (claim_state_r == CLAIM_RESP) begin
      o_claim_done_tag <= req_tag;
      o_desc_wr_tag    <= req_tag;
      o_desc_img       <= img_addr_r;
      o_desc_grid      <= grid_addr_r;
      o_desc_list      <= list_addr_r;
      o_desc_cap       <= cap_r;
      if (read_err_r) o_claim_status <= CLAIM_RING_ERR;
      else if (!own_r || misaligned) o_claim_status <= CLAIM_DESC_ERR;
      else o_claim_status <= CLAIM_OK;
    end
  end

  // ===========================================================================
  // Record write-back: body, B, own word, B
  // ===========================================================================
  typedef enum logic [2:0] {
    REC_IDLE,
    REC_BODY_AW,
    REC_BODY_W,
    REC_BODY_B,
    REC_OWN_AW,
    REC_OWN_W,
    REC_OWN_B,
    REC_DONE
  } rec_state_e;

  rec_state_e                                  rec_state_r;
  rec_state_e                                  rec_state_nxt;
  record_t                                     rec_r;
  logic       [AXI_ADDR_W-1:0]                 desc_addr_r;
  logic       [           1:0]                 w_count_r;
  logic                                        rec_err_r;
  logic       [           3:0][AXI_DATA_W-1:0] body;
  logic       [          31:0]                 status_word;
  logic       [          31:0]                 own_word;
  logic                                        w_wait_r;
  logic                                        strb_off;
  logic                                        strb_off_r;
  logic                                        own_off_r;
  logic                                        rec_stale_r;
  logic                                        rec_abandon;

  assign status_word = {
    rec_r.quality, 8'd0, rec_r.start_kept, rec_r.dropped, rec_r.stage, rec_r.reason
  };
  assign own_word = {29'd0, rec_r.dropped, 1'b1, 1'b0};

  always_comb begin
    body[0] = {rec_r.t_start, status_word, rec_r.seq};
    body[1] = {8'd0, rec_r.ego_speed, 5'd0, rec_r.det_count, rec_r.list_count, rec_r.t_last};
    body[2] = {
      rec_r.dfft_sat,
      rec_r.rfft_sat,
      12'd0,
      rec_r.sat_rx,
      rec_r.duplicate,
      2'd0,
      rec_r.short_long,
      rec_r.crc,
      rec_r.missing,
      rec_r.ego_health,
      rec_r.ego_heading
    };
    body[3] = {112'd0, rec_r.itfm_bursts};
  end

  assign o_rec_ready = (rec_state_r == REC_IDLE);

  always_comb begin
    rec_state_nxt = rec_state_r;
    case (rec_state_r)
      REC_IDLE:    if (i_rec_valid) rec_state_nxt = REC_BODY_AW;
      REC_BODY_AW: if (i_aw_ready) rec_state_nxt = REC_BODY_W;
      REC_BODY_W:  if (i_w_ready && w_count_r == 2'(BODY_BEATS - 1)) rec_state_nxt = REC_BODY_B;
      // A failed body ends the record with its error, so word 0 stays unwritten
      REC_BODY_B: begin
        if (i_b_valid) begin
          rec_state_nxt = rec_abandon ? REC_IDLE : i_b_resp[1] ? REC_DONE : REC_OWN_AW;
        end
      end
      REC_OWN_AW:  if (i_aw_ready) rec_state_nxt = REC_OWN_W;
      REC_OWN_W:   if (i_w_ready) rec_state_nxt = REC_OWN_B;
      REC_OWN_B:   if (i_b_valid) rec_state_nxt = own_off_r ? REC_IDLE : REC_DONE;
      default:     rec_state_nxt = REC_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_state_r      <= REC_IDLE;
      rec_stale_r      <= 1'b0;
      w_count_r        <= '0;
      rec_err_r        <= 1'b0;
      own_off_r        <= 1'b0;
      o_rec_done_valid <= 1'b0;
    end else begin
      rec_state_r      <= rec_state_nxt;
      rec_stale_r      <= rec_abandon && (rec_state_nxt != REC_IDLE);
      o_rec_done_valid <= (rec_state_r == REC_DONE);
      if (rec_state_r == REC_IDLE) begin
        w_count_r <= '0;
        rec_err_r <= 1'b0;
      end
      if (rec_state_r == REC_BODY_W && i_w_ready) w_count_r <= w_count_r + 1'b1;
      // A first word sent with strobes off was not written, so the record is not done
      if (rec_state_r == REC_OWN_W && i_w_ready) own_off_r <= strb_off;
      if ((rec_state_r == REC_BODY_B || rec_state_r == REC_OWN_B) && i_b_valid && i_b_resp[1]) begin
        rec_err_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_state_r == REC_IDLE && i_rec_valid) begin
      rec_r       <= i_rec;
      desc_addr_r <= i_ring_base + AXI_ADDR_W'({i_rec_index, 7'd0});
    end
    if (rec_state_r == REC_DONE) o_rec_done_err <= rec_err_r;
  end

  assign o_aw_valid = (rec_state_r == REC_BODY_AW) || (rec_state_r == REC_OWN_AW);
  assign o_aw.addr  = (rec_state_r == REC_BODY_AW) ? desc_addr_r + AXI_ADDR_W'(BODY_OFFSET) : desc_addr_r;
  assign o_aw.len = (rec_state_r == REC_BODY_AW) ? BEAT_LEN_W'(BODY_BEATS - 1) : '0;

  assign o_w_valid = (rec_state_r == REC_BODY_W) || (rec_state_r == REC_OWN_W);
  assign o_w.data = (rec_state_r == REC_BODY_W) ? body[w_count_r] : {96'd0, own_word};
  assign o_w.strb = strb_off ? '0 : (rec_state_r == REC_BODY_W) ? '1 : AXI_STRB_W'(16'h000F);
  assign o_w.last = (rec_state_r == REC_OWN_W) || (w_count_r == 2'(BODY_BEATS - 1));

  // A soft reset abandons the record, so owed beats go out with strobes off.
  // Strobes are fixed when a beat is first offered, as the W path requires.
  // The record stays abandoned until the writer is idle, because a soft reset
  // whose drain expires falls before the body's B has returned.
  assign rec_abandon = i_soft_reset || rec_stale_r;
  assign strb_off = w_wait_r ? strb_off_r : rec_abandon;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_wait_r   <= 1'b0;
      strb_off_r <= 1'b0;
    end else begin
      w_wait_r   <= o_w_valid && !i_w_ready;
      strb_off_r <= strb_off;
    end
  end

  assign o_idle = !claim_in_valid_r && (claim_state_r == CLAIM_IDLE) && !req_valid &&
      (rec_state_r == REC_IDLE);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_claim_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_in_valid_r |-> u_claim_queue.o_ready);
  a_desc_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   claim_state_r == CLAIM_DATA && i_r_valid && i_r.last |->
                   beat_count_r == 2'(DESC_READ_BEATS - 1));
  a_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rec_state_r != REC_IDLE |-> !o_rec_ready);
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ));

  a_stale_claims_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_r <= req_count);

  a_abandoned_claim_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   claim_abandon && claim_state_r == CLAIM_IDLE |=> !o_ar_valid);

  a_abandoned_record_no_own_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rec_abandon && rec_state_r == REC_BODY_B |=> rec_state_r != REC_OWN_AW);

  a_abandoned_record_blank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_w_valid && !w_wait_r && rec_abandon |-> o_w.strb == '0);

  a_no_stray_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_b_valid |-> (rec_state_r == REC_BODY_B) || (rec_state_r == REC_OWN_B));
`endif

endmodule
