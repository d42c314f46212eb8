// =============================================================================
// tdbs_ingest_expand.sv : event queue, expander and DC removal
// =============================================================================

// A queued record leaves one item a cycle, in item order. DATA items have
// the DC estimate removed on the way out.
module tdbs_ingest_expand
  import tdbs_pkg::*;
  import tdbs_ingest_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_soft_reset,
    input  logic                          i_push,
    input  ing_record_t                   i_record,
    output logic                          o_queue_ready,
    output logic        [QUEUE_CNT_W-1:0] o_queue_count,
    output logic                          o_beat_valid,
    input  logic                          i_beat_ready,
    output ing_beat_t                     o_beat
);

  localparam int unsigned ACC_W = 32;
  localparam int unsigned RECORD_W = $bits(ing_record_t);

  // ===========================================================================
  // Event queue
  // ===========================================================================
  logic                       head_valid;
  logic                       head_pop;
  logic        [RECORD_W-1:0] head_rdata;
  ing_record_t                head;

  tdbs_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_soft_reset),
      .i_valid(i_push),
      .o_ready(o_queue_ready),
      .i_data (i_record),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head_rdata),
      .o_count(o_queue_count)
  );

  assign head = ing_record_t'(head_rdata);

  // ===========================================================================
  // Expander and DC removal
  // ===========================================================================
  logic      [NUM_ITEMS-1:0]                    sent_r;
  logic      [NUM_ITEMS-1:0]                    sent_nxt;
  logic      [NUM_ITEMS-1:0]                    remaining;
  logic      [NUM_ITEMS-1:0]                    pick;
  logic                                         load;
  logic                                         emit;
  logic                                         out_valid_r;
  ing_beat_t                                    out_r;
  ing_beat_t                                    item;
  logic      [   NUM_RX-1:0][1:0][   ACC_W-1:0] acc_r;
  logic      [   NUM_RX-1:0][1:0][   ACC_W-1:0] acc_nxt;
  logic      [   NUM_RX-1:0][1:0][SAMPLE_W-1:0] dc_out;

  always_comb begin
    remaining = head.items & ~sent_r;
    pick      = remaining & (~remaining + 1'b1);
    load      = !out_valid_r || i_beat_ready;
    emit      = head_valid && load;
    head_pop  = emit && (remaining & ~pick) == '0;
    sent_nxt  = sent_r;
    if (emit) begin
      sent_nxt = head_pop ? '0 : (sent_r | pick);
    end

    // est = acc >>> K, y = sat_16(x - est), acc += x - est while K > 0
    acc_nxt = acc_r;
    for (int r = 0; r < NUM_RX; r++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [ACC_W-1:0] acc;
        logic signed [ACC_W-1:0] est;
        logic signed [SAMPLE_W-1:0] x;
        logic signed [ACC_W:0] diff;
        x    = head.data[r][part*SAMPLE_W+:SAMPLE_W];
        acc  = head.dc_clear ? '0 : acc_r[r][part];
        est  = acc >>> head.dc_shift;
        diff = (ACC_W + 1)'(x) - (ACC_W + 1)'(est);
        if (head.dc_shift == '0) begin
          dc_out[r][part] = x;
        end else if (diff > (ACC_W + 1)'(32767)) begin
          dc_out[r][part] = 16'sh7FFF;
        end else if (diff < -(ACC_W + 1)'(32768)) begin
          dc_out[r][part] = 16'sh8000;
        end else begin
          dc_out[r][part] = diff[SAMPLE_W-1:0];
        end
        if (emit && pick[IT_DT]) begin
          acc_nxt[r][part] = (head.dc_shift == '0) ? acc : acc + ACC_W'(x) - est;
        end
      end
    end

    item = '0;
    unique case (1'b1)
      pick[IT_CE1]: begin
        item.kind   = TOK_CHIRP_END;
        item.tag    = head.tag_a;
        item.loop   = head.close_loop;
        item.tx     = head.close_tx;
        item.zero   = head.close_zero;
        item.rx_sat = head.close_sat;
      end
      pick[IT_MS1]: begin
        item.kind  = TOK_MISSING;
        item.tag   = head.tag_a;
        item.loop  = head.miss_loop;
        item.tx    = head.miss_tx;
        item.index = NS_W'(head.miss_count);
      end
      pick[IT_FE1]: begin
        item.kind = TOK_FRAME_END;
        item.tag  = head.tag_a;
        item.drop = head.end_drop_a;
      end
      pick[IT_MS2]: begin
        item.kind  = TOK_MISSING;
        item.tag   = head.tag_b;
        item.index = NS_W'(head.lead_count);
      end
      pick[IT_DT]: begin
        item.kind  = TOK_DATA;
        item.tag   = head.tag_b;
        item.loop  = head.data_loop;
        item.tx    = head.data_tx;
        item.index = head.data_index;
        for (int r = 0; r < NUM_RX; r++) begin
          item.data[r] = {dc_out[r][1], dc_out[r][0]};
        end
      end
      pick[IT_CE2]: begin
        item.kind   = TOK_CHIRP_END;
        item.tag    = head.tag_b;
        item.loop   = head.data_loop;
        item.tx     = head.data_tx;
        item.zero   = head.last_zero;
        item.rx_sat = head.last_sat;
      end
      pick[IT_FE2]: begin
        item.kind = TOK_FRAME_END;
        item.tag  = head.tag_b;
        item.drop = head.end_drop_b;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      sent_r      <= '0;
      out_valid_r <= 1'b0;
    end else begin
      sent_r <= sent_nxt;
      if (load) begin
        out_valid_r <= emit;
      end
    end
  end

  // The estimate carries over between frames of one K. A change of K is
  // applied as a clear on the first DATA item of the next kept frame, which
  // is the first item that reads the accumulators after the change.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      acc_r <= '0;
    end else begin
      acc_r <= acc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      out_r <= item;
    end
  end

  assign o_beat_valid = out_valid_r;
  assign o_beat       = out_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
                   o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ));

  a_no_empty_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
                   head_valid |-> head.items != '0);

  // the estimate moves only on a DATA item with K > 0 or a clear
  a_dc_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
                   !(emit && pick[IT_DT] && (head.dc_shift != '0 || head.dc_clear)) |=> $stable(
      acc_r
  ));

  // K of the last DATA item, for the check that a change of K clears
  logic [ING_SHIFT_W-1:0] dt_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      dt_shift_r <= '0;
    end else if (emit && pick[IT_DT]) begin
      dt_shift_r <= head.dc_shift;
    end
  end

  a_dc_change_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
                   emit && pick[IT_DT] && head.dc_shift != dt_shift_r |-> head.dc_clear);
`endif

endmodule
