// ============================================================================
// rdq_iss_slot.v : multiplier E4 slot reservation
// ============================================================================

module rdq_iss_slot (
    clk,
    rst_n,
    slot_flush,
    slot_reserve,
    slot_k,
    slot_pipe_busy,
    slot_mul_busy
);

  `include "rdq_defs.vh"

  localparam integer SLOT_K_W = 6;

  // A pipeline operation in IS reaches E4 four cycles later.
  localparam integer SLOT_PIPE_E4 = 4;

  input wire clk;
  input wire rst_n;
  input wire slot_flush;

  // Multiply in IS, E4 offset k
  input wire slot_reserve;
  input wire [SLOT_K_W-1:0] slot_k;

  output wire slot_pipe_busy;
  output wire slot_mul_busy;

  // --------------------------------------------------------------------------
  // Reservation shift register
  // --------------------------------------------------------------------------
  // Bit d set: a multiplier result takes E4 d cycles from now. The vector is
  // padded to every value of k, so that no index passes its end.
  localparam integer SLOT_W = 1 << SLOT_K_W;

  reg [RDQ_K_MAX:0] slot_q;
  wire [SLOT_W-1:0] slot_all = {{(SLOT_W - RDQ_K_MAX - 1) {1'b0}}, slot_q};

  // The new reservation enters one place lower, as the register shifts.
  wire [RDQ_K_MAX:0] slot_one = {{RDQ_K_MAX{1'b0}}, 1'b1};
  wire [RDQ_K_MAX:0] slot_new = slot_reserve ? (slot_one << (slot_k - 1'b1)) : {(RDQ_K_MAX + 1) {1'b0}};
  wire [RDQ_K_MAX:0] slot_next = {1'b0, slot_q[RDQ_K_MAX:1]} | slot_new;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= {(RDQ_K_MAX + 1) {1'b0}};
    end else if (slot_flush) begin
      slot_q <= {(RDQ_K_MAX + 1) {1'b0}};
    end else begin
      slot_q <= slot_next;
    end
  end

  // --------------------------------------------------------------------------
  // Queries
  // --------------------------------------------------------------------------
  assign slot_pipe_busy = slot_q[SLOT_PIPE_E4];
  assign slot_mul_busy  = slot_all[slot_k];

endmodule
