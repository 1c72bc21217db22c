// ============================================================================
// rdq_bmul_xres.v : residue check of the radix conversion product
// ============================================================================
module rdq_bmul_xres (
    clk,
    rst_n,
    iss_flush,
    xres_tab,
    xres_tab_f,
    xres_tab_p,
    xres_mcand_load,
    xres_mcand_new,
    xres_step,
    xres_f_chunk,
    xres_f_prev,
    xres_clear,
    xres_iter,
    xres_s_chunk,
    xres_s_prev,
    xres_drop,
    xres_last,
    xres_p_held,
    xres_m_held,
    xres_low,
    xres_high,
    xres_done,
    xres_fail_e6
);
  `include "rdq_defs.vh"
  `include "rdq_xcv.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer XRES_STEP = 18;
  localparam integer XRES_LOW_W = 152;
  localparam integer XRES_HIGH_W = 102;
  localparam integer XRES_IDX_W = 5;
  localparam integer XRES_SUM_W = 12;
  localparam integer XRES_NIBBLES = 64;

  // The kept low part starts at product bit 262, so the bits that leave it
  // are counted from iteration 8, whose chunk holds product bits 9 to 0
  // above 8 bits of an earlier operation
  localparam [XRES_IDX_W-1:0] XRES_DROP0 = 5'd8;
  localparam integer XRES_DROP0_PAD = 8;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire iss_flush;

  input wire xres_tab;
  input wire [RDQ_XCV_W-1:0] xres_tab_f;
  input wire [RDQ_XCV_P5_W-1:0] xres_tab_p;
  input wire xres_mcand_load;
  input wire [RDQ_BSIG_W-1:0] xres_mcand_new;

  input wire xres_step;
  input wire [XRES_STEP-1:0] xres_f_chunk;
  input wire xres_f_prev;

  input wire xres_clear;
  input wire xres_iter;
  input wire [XRES_STEP-1:0] xres_s_chunk;
  input wire xres_s_prev;
  input wire [XRES_STEP-1:0] xres_drop;

  input wire xres_last;
  input wire [RDQ_XCV_P5_W-1:0] xres_p_held;
  input wire [RDQ_BSIG_W-1:0] xres_m_held;
  input wire [XRES_LOW_W-1:0] xres_low;
  input wire [XRES_HIGH_W-1:0] xres_high;
  input wire xres_done;

  output reg xres_fail_e6;

  // ===========================================================================
  // Operand residues at their loads
  // ===========================================================================
  wire [3:0] xres_tab_f_r;
  wire [3:0] xres_tab_p_r;
  wire [3:0] xres_mcand_new_r;

  rdq_res #(
      .WIDTH (RDQ_XCV_W),
      .SIGNED(0)
  ) u_tab_f (
      .res_dec  (1'b0),
      .res_value(xres_tab_f),
      .res_out  (xres_tab_f_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (RDQ_XCV_P5_W),
      .SIGNED(0)
  ) u_tab_p (
      .res_dec  (1'b0),
      .res_value(xres_tab_p),
      .res_out  (xres_tab_p_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (RDQ_BSIG_W),
      .SIGNED(0)
  ) u_mcand_new (
      .res_dec  (1'b0),
      .res_value(xres_mcand_new),
      .res_out  (xres_mcand_new_r),
      .res_mod3 ()
  );

  reg [3:0] xres_f_cap;
  reg [3:0] xres_p_cap;
  reg [3:0] xres_m_cap;

  always @(posedge clk) begin
    if (xres_tab) begin
      xres_f_cap <= xres_tab_f_r;
      xres_p_cap <= xres_tab_p_r;
    end
    if (xres_mcand_load) begin
      xres_m_cap <= xres_mcand_new_r;
    end
  end

  // ===========================================================================
  // Serial multiplier: F as its steps read it
  // ===========================================================================
  // Step k reads the signed chunk plus the borrow bit at weight 2^(18 k),
  // which is 1 or 4 modulo 15. The copies are flop to flop, and the sums
  // run a cycle behind.
  reg [XRES_IDX_W-1:0] xres_step_idx;
  reg [XRES_STEP-1:0] xres_f_copy;
  reg xres_f_copy_prev;
  reg xres_f_copy_odd;
  reg xres_f_copy_first;
  reg xres_f_copy_live;

  always @(posedge clk) begin
    if (xres_tab) begin
      xres_step_idx <= {XRES_IDX_W{1'b0}};
    end else if (xres_step) begin
      xres_step_idx <= xres_step_idx + {{(XRES_IDX_W - 1) {1'b0}}, 1'b1};
    end
    if (xres_step) begin
      xres_f_copy       <= xres_f_chunk;
      xres_f_copy_prev  <= xres_f_prev;
      xres_f_copy_odd   <= xres_step_idx[0];
      xres_f_copy_first <= xres_step_idx == {XRES_IDX_W{1'b0}};
    end
  end

  // ===========================================================================
  // Array: S as the recoder reads it, and the bits that leave the product
  // ===========================================================================
  reg [XRES_IDX_W-1:0] xres_iter_idx;
  reg [XRES_STEP-1:0] xres_s_copy;
  reg xres_s_copy_prev;
  reg xres_s_copy_odd;
  reg xres_s_copy_first;
  reg xres_s_copy_live;
  reg [XRES_STEP-1:0] xres_d_copy;
  reg xres_d_copy_first;
  reg xres_d_copy_live;

  always @(posedge clk) begin
    if (xres_clear) begin
      xres_iter_idx <= {XRES_IDX_W{1'b0}};
    end else if (xres_iter) begin
      xres_iter_idx <= xres_iter_idx + {{(XRES_IDX_W - 1) {1'b0}}, 1'b1};
    end
    if (xres_iter) begin
      xres_s_copy <= xres_s_chunk;
      xres_s_copy_prev <= xres_s_prev;
      xres_s_copy_odd <= xres_iter_idx[0];
      xres_s_copy_first <= xres_iter_idx == {XRES_IDX_W{1'b0}};
      xres_d_copy       <= (xres_iter_idx == XRES_DROP0) ?
          {xres_drop[XRES_STEP-1:XRES_DROP0_PAD], {XRES_DROP0_PAD{1'b0}}} : xres_drop;
      xres_d_copy_first <= xres_iter_idx == XRES_DROP0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xres_f_copy_live <= 1'b0;
      xres_s_copy_live <= 1'b0;
      xres_d_copy_live <= 1'b0;
    end else begin
      xres_f_copy_live <= xres_step & ~iss_flush;
      xres_s_copy_live <= xres_iter & ~iss_flush;
      xres_d_copy_live <= xres_iter & ~iss_flush & (xres_iter_idx >= XRES_DROP0);
    end
  end

  // ---------------------------------------------------------------------------
  // Running sums
  // ---------------------------------------------------------------------------
  wire [3:0] xres_f_copy_r;
  wire [3:0] xres_s_copy_r;
  wire [3:0] xres_d_copy_r;

  rdq_res #(
      .WIDTH (XRES_STEP),
      .SIGNED(1)
  ) u_f_copy (
      .res_dec  (1'b0),
      .res_value(xres_f_copy),
      .res_out  (xres_f_copy_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (XRES_STEP),
      .SIGNED(1)
  ) u_s_copy (
      .res_dec  (1'b0),
      .res_value(xres_s_copy),
      .res_out  (xres_s_copy_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (XRES_STEP),
      .SIGNED(0)
  ) u_d_copy (
      .res_dec  (1'b0),
      .res_value(xres_d_copy),
      .res_out  (xres_d_copy_r),
      .res_mod3 ()
  );

  // Times 4 modulo 15 is a rotate by two bits. The drops share the parity
  // of the iteration, because 2^(18 i - 152) is 4^i modulo 15.
  wire [3:0] xres_f_term = xres_f_copy_odd ? {xres_f_copy_r[1:0], xres_f_copy_r[3:2]} :
      xres_f_copy_r;
  wire [3:0] xres_f_term_prev = xres_f_copy_odd ? {1'b0, xres_f_copy_prev, 2'b00} :
      {3'b000, xres_f_copy_prev};
  wire [3:0] xres_s_term = xres_s_copy_odd ? {xres_s_copy_r[1:0], xres_s_copy_r[3:2]} :
      xres_s_copy_r;
  wire [3:0] xres_s_term_prev = xres_s_copy_odd ? {1'b0, xres_s_copy_prev, 2'b00} :
      {3'b000, xres_s_copy_prev};
  wire [3:0] xres_d_term = xres_s_copy_odd ? {xres_d_copy_r[1:0], xres_d_copy_r[3:2]} :
      xres_d_copy_r;

  reg [3:0] xres_f_read;
  reg [3:0] xres_s_read;
  reg [3:0] xres_d_read;
  wire [3:0] xres_f_read_next;
  wire [3:0] xres_s_read_next;
  wire [3:0] xres_d_read_next;

  rdq_res #(
      .WIDTH (12),
      .SIGNED(0)
  ) u_f_read (
      .res_dec  (1'b0),
      .res_value({xres_f_copy_first ? 4'd0 : xres_f_read, xres_f_term, xres_f_term_prev}),
      .res_out  (xres_f_read_next),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (12),
      .SIGNED(0)
  ) u_s_read (
      .res_dec  (1'b0),
      .res_value({xres_s_copy_first ? 4'd0 : xres_s_read, xres_s_term, xres_s_term_prev}),
      .res_out  (xres_s_read_next),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (8),
      .SIGNED(0)
  ) u_d_read (
      .res_dec  (1'b0),
      .res_value({xres_d_copy_first ? 4'd0 : xres_d_read, xres_d_term}),
      .res_out  (xres_d_read_next),
      .res_mod3 ()
  );

  always @(posedge clk) begin
    if (xres_f_copy_live) begin
      xres_f_read <= xres_f_read_next;
    end
    if (xres_s_copy_live) begin
      xres_s_read <= xres_s_read_next;
    end
    if (xres_d_copy_live) begin
      xres_d_read <= xres_d_read_next;
    end
  end

  // ===========================================================================
  // Stage 1: kept product and held operands after the last iteration
  // ===========================================================================
  reg xres_s1_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xres_s1_live <= 1'b0;
    end else begin
      xres_s1_live <= xres_last & ~iss_flush;
    end
  end

  wire [3:0] xres_low_r;
  wire [3:0] xres_high_r;
  wire [3:0] xres_m_held_r;

  rdq_res #(
      .WIDTH (XRES_LOW_W),
      .SIGNED(0)
  ) u_low (
      .res_dec  (1'b0),
      .res_value(xres_low),
      .res_out  (xres_low_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (XRES_HIGH_W),
      .SIGNED(0)
  ) u_high (
      .res_dec  (1'b0),
      .res_value(xres_high),
      .res_out  (xres_high_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (RDQ_BSIG_W),
      .SIGNED(0)
  ) u_m_held (
      .res_dec  (1'b0),
      .res_value(xres_m_held),
      .res_out  (xres_m_held_r),
      .res_mod3 ()
  );

  // ---------------------------------------------------------------------------
  // Held P, summed now and folded in stage 2
  // ---------------------------------------------------------------------------
  // P also drives every Booth row of the serial multiplier, so its flops
  // carry a heavy load. Its exact nibble sum, which is P modulo 15 before
  // the fold, is registered instead of the residue.
  function automatic [XRES_SUM_W-1:0] nibble_sum;
    input [4*XRES_NIBBLES-1:0] value;
    reg [XRES_SUM_W*XRES_NIBBLES-1:0] node;
    integer count;
    integer nibble;
    begin
      for (nibble = 0; nibble < XRES_NIBBLES; nibble = nibble + 1) begin
        node[XRES_SUM_W*nibble+:XRES_SUM_W] = {{(XRES_SUM_W - 4) {1'b0}}, value[4*nibble+:4]};
      end
      for (count = XRES_NIBBLES / 2; count >= 1; count = count / 2) begin
        for (nibble = 0; nibble < count; nibble = nibble + 1) begin
          node[XRES_SUM_W*nibble+:XRES_SUM_W] = node[XRES_SUM_W*(2*nibble)+:XRES_SUM_W] +
              node[XRES_SUM_W*(2*nibble+1)+:XRES_SUM_W];
        end
      end
      nibble_sum = node[XRES_SUM_W-1:0];
    end
  endfunction

  wire [XRES_SUM_W-1:0] xres_p_held_sum = nibble_sum(
      {{(4 * XRES_NIBBLES - RDQ_XCV_P5_W) {1'b0}}, xres_p_held}
  );

  reg [3:0] xres_low_s2;
  reg [3:0] xres_high_s2;
  reg [XRES_SUM_W-1:0] xres_p_held_s2;
  reg [3:0] xres_m_held_s2;
  reg xres_s2_live;

  always @(posedge clk) begin
    if (xres_s1_live) begin
      xres_low_s2    <= xres_low_r;
      xres_high_s2   <= xres_high_r;
      xres_p_held_s2 <= xres_p_held_sum;
      xres_m_held_s2 <= xres_m_held_r;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xres_s2_live <= 1'b0;
    end else begin
      xres_s2_live <= xres_s1_live & ~iss_flush;
    end
  end

  // ===========================================================================
  // Stage 2: compare
  // ===========================================================================
  // S = F x P and the product is M x S. The kept low part starts at bit
  // 262 and the high part at bit 414, both 4 modulo 15.
  wire [3:0] xres_s_pred_next;
  wire [3:0] xres_pred_next;
  wire [3:0] xres_check_r;
  wire [3:0] xres_p_held_r;

  rdq_res_mul u_s_pred (
      .res_dec(1'b0),
      .res_a  (xres_f_cap),
      .res_b  (xres_p_cap),
      .res_out(xres_s_pred_next)
  );

  rdq_res_mul u_pred (
      .res_dec(1'b0),
      .res_a  (xres_m_cap),
      .res_b  (xres_s_pred_next),
      .res_out(xres_pred_next)
  );

  // The predictions are registered every cycle, which keeps both
  // multiplies out of the compare cycle. The captures are loaded in the
  // table cycle and with the multiplicand, both well ahead of stage 2, and
  // the next operation loads them no earlier than the hand-over cycle.
  reg [3:0] xres_s_pred;
  reg [3:0] xres_pred;

  always @(posedge clk) begin
    xres_s_pred <= xres_s_pred_next;
    xres_pred   <= xres_pred_next;
  end

  rdq_res #(
      .WIDTH (16),
      .SIGNED(0)
  ) u_check (
      .res_dec(1'b0),
      .res_value({
        xres_high_s2[1:0],
        xres_high_s2[3:2],
        xres_low_s2[1:0],
        xres_low_s2[3:2],
        xres_d_read,
        ~xres_pred
      }),
      .res_out(xres_check_r),
      .res_mod3()
  );

  rdq_res #(
      .WIDTH (XRES_SUM_W),
      .SIGNED(0)
  ) u_p_held (
      .res_dec  (1'b0),
      .res_value(xres_p_held_s2),
      .res_out  (xres_p_held_r),
      .res_mod3 ()
  );

  wire xres_bad_product = xres_check_r != 4'd0;
  wire xres_bad_s = xres_s_read != xres_s_pred;
  wire xres_bad_f = xres_f_read != xres_f_cap;
  wire xres_bad_p = xres_p_held_r != xres_p_cap;
  wire xres_bad_m = xres_m_held_s2 != xres_m_cap;

  // The result waits for the hand-over, which a flush can still cancel
  reg  xres_bad;

  always @(posedge clk) begin
    if (xres_s2_live) begin
      xres_bad <= xres_bad_product | xres_bad_s | xres_bad_f | xres_bad_p | xres_bad_m;
    end
  end

  // ===========================================================================
  // E6 result
  // ===========================================================================
  reg [1:0] xres_wait;

  // Kept apart from the converter's equal control flops, which synthesis
  // would merge with them
  (* dont_touch = "true" *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xres_wait    <= 2'b00;
      xres_fail_e6 <= 1'b0;
    end else if (iss_flush) begin
      xres_wait    <= 2'b00;
      xres_fail_e6 <= 1'b0;
    end else begin
      xres_wait    <= {xres_wait[0], xres_done};
      xres_fail_e6 <= xres_wait[1] & xres_bad;
    end
  end

endmodule
