// =============================================================================
// tdbs_dbsm_rowbuf.sv : banked row accumulators, drain and log2 pixels
// =============================================================================

// Each of the eight pixel banks has one RAM per row buffer, so a splat into
// one buffer never competes with the drain and clear of the other. A bank
// takes one read-modify-write a cycle. The read returns a cycle after it is
// issued and the sum is written a cycle later, so the two younger writes to
// the same word are forwarded, and a read of the word being written is not
// issued at all (the RAM does not define it).
module tdbs_dbsm_rowbuf
  import tdbs_pkg::*;
  import tdbs_dbsm_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_start,
    input  logic      [  TAG_W-1:0] i_tag,
    input  logic      [LOG2N_W-1:0] i_log2_nr,
    input  logic                    i_claim,
    input  logic                    i_claim_buffer,
    output logic      [        1:0] o_free,
    input  logic                    i_splat_valid,
    input  splat_t                  i_splat,
    output logic                    o_img_valid,
    input  logic                    i_img_ready,
    output img_beat_t               o_img,
    output logic                    o_busy
);

  localparam int A_W = BANK_ADDR_W;
  localparam int IMG_DEPTH = 8;
  localparam int IMG_CNT_W = $clog2(IMG_DEPTH + 1);
  localparam int DRAIN_STAGES = 5;
  localparam int LEAD_W = 6;
  localparam logic [A_W-1:0] LAST_ADDR = A_W'(BANK_DEPTH - 1);

  // Each bank RAM is padded from 75 to 128 words so that the wrapper maps it
  // to one register-file macro rather than 3,300 flops and their read mux.
  localparam int RAM_DEPTH = 1 << A_W;

  // ===========================================================================
  // Control state
  // ===========================================================================
  logic [        1:0]            in_use_r;
  logic [        1:0]            in_use_nxt;
  logic [        1:0]            full_r;
  logic [        1:0]            full_nxt;
  logic                          clearing_r;
  logic                          clearing_nxt;
  logic                          dirty_r;
  logic                          dirty_nxt;
  logic [    A_W-1:0]            clear_addr_r;
  logic [    A_W-1:0]            clear_addr_nxt;
  logic                          draining_r;
  logic                          draining_nxt;
  logic [    A_W-1:0]            drain_addr_r;
  logic [    A_W-1:0]            drain_addr_nxt;
  logic [  BIN_W-1:0]            drain_row_r;
  logic [  BIN_W-1:0]            drain_row_nxt;
  logic [LOG2N_W-1:0]            log2_nr_r;
  logic [  TAG_W-1:0]            tag_r;

  // ===========================================================================
  // Splat request per bank
  // ===========================================================================
  logic [  BANKS-1:0]            r0_valid_r;
  logic [  BANKS-1:0][  A_W-1:0] r0_addr_r;
  logic [  BANKS-1:0][ACC_W-1:0] r0_add_r;
  logic                          r0_buffer_r;
  logic                          r0_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r0_valid_r <= '0;
      r0_last_r  <= 1'b0;
    end else begin
      for (int k = 0; k < BANKS; k++) begin
        r0_valid_r[k] <= i_splat_valid && !i_flush &&
            ((i_splat.hit0 && i_splat.pixel0[2:0] == 3'(k)) ||
             (i_splat.hit1 && i_splat.pixel1[2:0] == 3'(k)));
      end
      r0_last_r <= i_splat_valid && !i_flush && i_splat.row_last;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < BANKS; k++) begin
      if (i_splat.hit1 && i_splat.pixel1[2:0] == 3'(k)) begin
        r0_addr_r[k] <= i_splat.pixel1[PIX_W-2:3];
        r0_add_r[k]  <= i_splat.add1;
      end else begin
        r0_addr_r[k] <= i_splat.pixel0[PIX_W-2:3];
        r0_add_r[k]  <= i_splat.add0;
      end
    end
    r0_buffer_r <= i_splat.buffer;
  end

  // ===========================================================================
  // Read-modify-write pipeline per bank
  // ===========================================================================
  logic [BANKS-1:0]                       r1_valid_r;
  logic [BANKS-1:0][  A_W-1:0]            r1_addr_r;
  logic [BANKS-1:0][ACC_W-1:0]            r1_add_r;
  logic                                   r1_buffer_r;
  logic                                   r1_last_r;
  logic [BANKS-1:0]                       w_valid_r;
  logic [BANKS-1:0][  A_W-1:0]            w_addr_r;
  logic [BANKS-1:0][ACC_W-1:0]            w_data_r;
  logic                                   w_buffer_r;
  logic                                   w_last_r;
  logic [BANKS-1:0]                       w2_valid_r;
  logic [BANKS-1:0][  A_W-1:0]            w2_addr_r;
  logic [BANKS-1:0][ACC_W-1:0]            w2_data_r;
  logic                                   w2_buffer_r;

  logic [      1:0][BANKS-1:0]            ram_ren;
  logic [      1:0][BANKS-1:0][  A_W-1:0] ram_raddr;
  logic [      1:0][BANKS-1:0]            ram_wen;
  logic [      1:0][BANKS-1:0][  A_W-1:0] ram_waddr;
  logic [      1:0][BANKS-1:0][ACC_W-1:0] ram_wdata;
  logic [      1:0][BANKS-1:0][ACC_W-1:0] ram_rdata;

  logic [BANKS-1:0]                       splat_read;
  logic [BANKS-1:0]                       w_hit;
  logic [BANKS-1:0]                       w2_hit;
  logic [BANKS-1:0][ACC_W-1:0]            base;

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      splat_read[k] = r0_valid_r[k] &&
          !(w_valid_r[k] && w_buffer_r == r0_buffer_r && w_addr_r[k] == r0_addr_r[k]);

      // younger writes to the word being summed
      w_hit[k] = w_valid_r[k] && w_buffer_r == r1_buffer_r && w_addr_r[k] == r1_addr_r[k];
      w2_hit[k] = w2_valid_r[k] && w2_buffer_r == r1_buffer_r && w2_addr_r[k] == r1_addr_r[k];

      if (w_hit[k]) begin
        base[k] = w_data_r[k];
      end else if (w2_hit[k]) begin
        base[k] = w2_data_r[k];
      end else begin
        base[k] = ram_rdata[r1_buffer_r][k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= '0;
      r1_last_r  <= 1'b0;
      w_valid_r  <= '0;
      w_last_r   <= 1'b0;
      w2_valid_r <= '0;
    end else if (i_flush) begin
      r1_valid_r <= '0;
      r1_last_r  <= 1'b0;
      w_valid_r  <= '0;
      w_last_r   <= 1'b0;
      w2_valid_r <= '0;
    end else begin
      r1_valid_r <= r0_valid_r;
      r1_last_r  <= r0_last_r;
      w_valid_r  <= r1_valid_r;
      w_last_r   <= r1_last_r;
      w2_valid_r <= w_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_addr_r   <= r0_addr_r;
    r1_add_r    <= r0_add_r;
    r1_buffer_r <= r0_buffer_r;
    w_addr_r    <= r1_addr_r;
    w_buffer_r  <= r1_buffer_r;
    for (int k = 0; k < BANKS; k++) begin
      w_data_r[k] <= base[k] + r1_add_r[k];
    end
    w2_addr_r   <= w_addr_r;
    w2_data_r   <= w_data_r;
    w2_buffer_r <= w_buffer_r;
  end

  // ===========================================================================
  // Drain read and clear
  // ===========================================================================
  logic [   IMG_CNT_W-1:0] img_count;
  logic [DRAIN_STAGES-1:0] drain_pipe_r;
  logic [DRAIN_STAGES-1:0] drain_pipe_nxt;
  logic                    drain_buffer;
  logic                    drain_issue;
  logic                    drain_clear_r;
  logic [         A_W-1:0] drain_clear_addr_r;
  logic                    drain_clear_buffer_r;
  logic [     IMG_CNT_W:0] drain_committed;

  always_comb begin
    drain_buffer = drain_row_r[0];
    drain_committed = (IMG_CNT_W + 1)'(img_count) + (IMG_CNT_W + 1)'($countones(drain_pipe_r));
    drain_issue = draining_r && !i_flush && drain_committed < (IMG_CNT_W + 1)'(IMG_DEPTH);
  end

  // ===========================================================================
  // RAMs
  // ===========================================================================
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < BANKS; k++) begin
        ram_ren[b][k]   = 1'b0;
        ram_raddr[b][k] = r0_addr_r[k];
        ram_wen[b][k]   = 1'b0;
        ram_waddr[b][k] = w_addr_r[k];
        ram_wdata[b][k] = w_data_r[k];

        if (drain_issue && drain_buffer == 1'(b)) begin
          ram_ren[b][k]   = 1'b1;
          ram_raddr[b][k] = drain_addr_r;
        end else if (splat_read[k] && r0_buffer_r == 1'(b)) begin
          ram_ren[b][k] = 1'b1;
        end

        if (clearing_r) begin
          ram_wen[b][k]   = 1'b1;
          ram_waddr[b][k] = clear_addr_r;
          ram_wdata[b][k] = '0;
        end else if (drain_clear_r && drain_clear_buffer_r == 1'(b)) begin
          ram_wen[b][k]   = 1'b1;
          ram_waddr[b][k] = drain_clear_addr_r;
          ram_wdata[b][k] = '0;
        end else if (w_valid_r[k] && w_buffer_r == 1'(b)) begin
          ram_wen[b][k] = 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    for (genvar k = 0; k < BANKS; k++) begin : g_bank
      tdbs_ram_1r1w #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(ACC_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_wen  (ram_wen[b][k]),
          .i_waddr(ram_waddr[b][k]),
          .i_wdata(ram_wdata[b][k]),
          .i_ren  (ram_ren[b][k]),
          .i_raddr(ram_raddr[b][k]),
          .o_rdata(ram_rdata[b][k])
      );
    end
  end

  // ===========================================================================
  // Log2 of the drained pixels
  // ===========================================================================
  logic [       BANKS-1:0][ ACC_W-1:0] d1_value_r;
  logic [       BANKS-1:0][ ACC_W-1:0] d2_value_r;
  logic [       BANKS-1:0][LEAD_W-1:0] d2_lead_r;
  logic [       BANKS-1:0]             d2_zero_r;
  logic [       BANKS-1:0][       7:0] d3_mant_r;
  logic [       BANKS-1:0][       7:0] d3_frac;
  logic [       BANKS-1:0][LEAD_W-1:0] d3_lead_r;
  logic [       BANKS-1:0]             d3_zero_r;
  logic [       BANKS-1:0][ LOG_W-1:0] d4_pixel_r;
  logic [DRAIN_STAGES-1:1][ BIN_W-1:0] drain_row_pipe_r;
  logic [DRAIN_STAGES-1:1]             drain_last_pipe_r;
  logic [       BIN_W-1:0]             d4_row_r;
  logic                                d4_last_r;

  logic [       BANKS-1:0][LEAD_W-1:0] lead;
  logic [       BANKS-1:0][ ACC_W-1:0] normalized;

  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      lead[k] = '0;
      for (int i = 0; i < ACC_W; i++) begin
        if (d1_value_r[k][i]) begin
          lead[k] = LEAD_W'(i);
        end
      end
      normalized[k] = d2_value_r[k] << (LEAD_W'(ACC_W - 1) - d2_lead_r[k]);
    end
  end

  for (genvar k = 0; k < BANKS; k++) begin : g_log
    tdbs_log_lut u_log (
        .i_mant(d3_mant_r[k]),
        .o_frac(d3_frac[k])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < BANKS; k++) begin
      d1_value_r[k] <= ram_rdata[drain_clear_buffer_r][k];
      d2_value_r[k] <= d1_value_r[k];
      d2_lead_r[k]  <= lead[k];
      d2_zero_r[k]  <= d1_value_r[k] == '0;
      d3_mant_r[k]  <= normalized[k][ACC_W-2-:8];
      d3_lead_r[k]  <= d2_lead_r[k];
      d3_zero_r[k]  <= d2_zero_r[k];
      d4_pixel_r[k] <= d3_zero_r[k] ? '0 : {2'b0, d3_lead_r[k], d3_frac[k]};
    end
    drain_row_pipe_r[1] <= drain_row_r;
    drain_last_pipe_r[1] <= drain_addr_r == LAST_ADDR &&
        drain_row_r == BIN_W'((BIN_W + 1)'(1) << log2_nr_r) - 1'b1;
    for (int s = 2; s < DRAIN_STAGES; s++) begin
      drain_row_pipe_r[s]  <= drain_row_pipe_r[s-1];
      drain_last_pipe_r[s] <= drain_last_pipe_r[s-1];
    end
    d4_row_r  <= drain_row_pipe_r[DRAIN_STAGES-1];
    d4_last_r <= drain_last_pipe_r[DRAIN_STAGES-1];
  end

  // ===========================================================================
  // Image beat buffer
  // ===========================================================================
  img_beat_t img_in;
  logic      img_in_ready;
  logic      img_out_valid;
  logic      flush_r;

  always_comb begin
    img_in.tag  = tag_r;
    img_in.row  = d4_row_r;
    img_in.last = d4_last_r;
    img_in.data = d4_pixel_r;
  end

  tdbs_fifo #(
      .WIDTH($bits(img_beat_t)),
      .DEPTH(IMG_DEPTH)
  ) u_img (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(drain_pipe_r[DRAIN_STAGES-1]),
      .o_ready(img_in_ready),
      .i_data (img_in),
      .o_valid(img_out_valid),
      .i_ready(i_img_ready || flush_r),
      .o_data (o_img),
      .o_count(img_count)
  );

  // ===========================================================================
  // Buffer states
  // ===========================================================================
  always_comb begin
    in_use_nxt     = in_use_r;
    full_nxt       = full_r;
    clearing_nxt   = clearing_r;
    dirty_nxt      = dirty_r || w_valid_r != '0;
    clear_addr_nxt = clear_addr_r;
    draining_nxt   = draining_r;
    drain_addr_nxt = drain_addr_r;
    drain_row_nxt  = drain_row_r;
    drain_pipe_nxt = {drain_pipe_r[DRAIN_STAGES-2:0], drain_issue};

    if (i_claim) begin
      in_use_nxt[i_claim_buffer] = 1'b1;
    end

    // the row's last request has been written
    if (w_last_r) begin
      full_nxt[w_buffer_r] = 1'b1;
    end

    if (!draining_r && full_r[drain_buffer]) begin
      draining_nxt   = 1'b1;
      drain_addr_nxt = '0;
    end

    if (drain_issue) begin
      drain_addr_nxt = drain_addr_r + 1'b1;
      if (drain_addr_r == LAST_ADDR) begin
        draining_nxt = 1'b0;
        drain_row_nxt = drain_row_r + 1'b1;
        full_nxt[drain_buffer] = 1'b0;
      end
    end

    // the buffer is free once its last word is cleared
    if (drain_clear_r && drain_clear_addr_r == LAST_ADDR) begin
      in_use_nxt[drain_clear_buffer_r] = 1'b0;
    end

    if (clearing_r) begin
      clear_addr_nxt = clear_addr_r + 1'b1;
      if (clear_addr_r == LAST_ADDR) begin
        clearing_nxt = 1'b0;
        dirty_nxt    = 1'b0;
      end
    end

    if (i_start) begin
      drain_row_nxt = '0;
    end

    if (i_flush) begin
      in_use_nxt     = '0;
      full_nxt       = '0;
      draining_nxt   = 1'b0;
      drain_pipe_nxt = '0;
    end

    // a flush may leave partial sums behind, so the words are cleared once
    if (i_flush && dirty_r && !clearing_r) begin
      clearing_nxt   = 1'b1;
      clear_addr_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r      <= '0;
      full_r        <= '0;
      clearing_r    <= 1'b1;
      dirty_r       <= 1'b0;
      clear_addr_r  <= '0;
      draining_r    <= 1'b0;
      drain_addr_r  <= '0;
      drain_row_r   <= '0;
      drain_pipe_r  <= '0;
      drain_clear_r <= 1'b0;
    end else begin
      in_use_r      <= in_use_nxt;
      full_r        <= full_nxt;
      clearing_r    <= clearing_nxt;
      dirty_r       <= dirty_nxt;
      clear_addr_r  <= clear_addr_nxt;
      draining_r    <= draining_nxt;
      drain_addr_r  <= drain_addr_nxt;
      drain_row_r   <= drain_row_nxt;
      drain_pipe_r  <= drain_pipe_nxt;
      drain_clear_r <= drain_issue;
    end
  end

  // Row count and tag of the frame, read only on a drain after a start
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      log2_nr_r <= i_log2_nr;
      tag_r     <= i_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    drain_clear_addr_r   <= drain_addr_r;
    drain_clear_buffer_r <= drain_buffer;
  end

  // The output sees a flush a cycle late, so no input reaches o_img_valid
  // without a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= i_flush;
    end
  end

  assign o_img_valid = img_out_valid && !flush_r;

  assign o_free = ~in_use_r & {2{!clearing_r}};
  assign o_busy = clearing_r || draining_r || in_use_r != '0 || drain_pipe_r != '0 ||
      img_count != '0 || r0_valid_r != '0 || r1_valid_r != '0 || w_valid_r != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_img_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   drain_pipe_r[DRAIN_STAGES-1] |-> img_in_ready);

  a_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim |-> o_free[i_claim_buffer]);

  a_splat_not_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r0_valid_r != '0 |-> in_use_r[r0_buffer_r] && !full_r[r0_buffer_r]);
`endif

endmodule
