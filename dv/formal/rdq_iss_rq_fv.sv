// ============================================================================
// rdq_iss_rq_fv.sv : formal harness of the report placeholders
// ============================================================================

module rdq_iss_rq_fv (
    clk,
    rst_n,
    push_req,
    push_tag,
    push_flags,
    push_trap,
    push_cause,
    push_host,
    push_pending,
    push_store,
    fill_req,
    fill_flags,
    store_fill_req,
    retire_ready,
    watch,
    watch_store
);

  `include "rdq_defs.vh"

  localparam integer RQ_CNT_W = RDQ_RQ_IDX_W + 1;
  localparam integer ST_CNT_W = RDQ_SQ_IDX_W + 1;
  localparam integer RQ_W = RDQ_TAG_W + RDQ_FLAG_W + 1 + RDQ_CAUSE_W + RDQ_HOST_W;
  localparam integer FLAGS_LO = RDQ_HOST_W + RDQ_CAUSE_W + 1;

  input logic clk;
  input logic rst_n;
  input logic push_req;
  input logic [RDQ_TAG_W-1:0] push_tag;
  input logic [RDQ_FLAG_W-1:0] push_flags;
  input logic push_trap;
  input logic [RDQ_CAUSE_W-1:0] push_cause;
  input logic [RDQ_HOST_W-1:0] push_host;
  input logic push_pending;
  input logic push_store;
  input logic fill_req;
  input logic [RDQ_FLAG_W-1:0] fill_flags;
  input logic store_fill_req;
  input logic retire_ready;
  input logic watch;
  input logic watch_store;

  // --------------------------------------------------------------------------
  // Report queue
  // --------------------------------------------------------------------------
  logic                    rq_full;
  logic [RDQ_RQ_IDX_W-1:0] push_index;
  logic                    retire_valid;
  logic [   RDQ_TAG_W-1:0] retire_tag;
  logic [  RDQ_FLAG_W-1:0] retire_flags;
  logic                    retire_trap;
  logic [ RDQ_CAUSE_W-1:0] retire_cause;
  logic [  RDQ_HOST_W-1:0] retire_host;

  logic                    div_waiting;
  logic [RDQ_RQ_IDX_W-1:0] div_index;

  // A divide placeholder is pushed only while no other one waits, because
  // one divide runs at a time, and at most eight stores wait for the L1.
  wire store_room = u_dut.rq_st_count_q != ST_CNT_W'(RDQ_SQ_DEPTH);
  wire push = push_req && !rq_full && (!push_pending || (push_store ? store_room : !div_waiting));
  wire div_push = push && push_pending && !push_store;
  wire store_push = push && push_pending && push_store;
  wire fill = fill_req && div_waiting;
  wire store_fill = store_fill_req && u_dut.rq_store_waiting;
  wire take = retire_valid && retire_ready;

  // Reports held, in the queue and the output register
  wire [RQ_CNT_W-1:0] held = u_dut.rq_count_q + RQ_CNT_W'(u_dut.rq_out_valid_q);
  wire head_complete = u_dut.rq_count_q != '0 && !u_dut.rq_pending[u_dut.rq_head_q];

  rdq_iss_rq u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rq_push      (push),
      .rq_push_tag  (push_tag),
      .rq_push_flags(push_flags),
      .rq_push_trap (push_trap),
      .rq_push_cause(push_cause),
      .rq_push_host (push_host),
      .rq_push_pending(push_pending),
      .rq_push_store(push_store),
      .rq_push_index(push_index),
      .rq_fill      (fill),
      .rq_fill_index(div_index),
      .rq_fill_flags(fill_flags),
      .rq_fill_chk  ('0),
      .rq_store_fill(store_fill),
      .rq_store_error(1'b0),
      .rq_full      (rq_full),
      .retire_valid (retire_valid),
      .retire_ready (retire_ready),
      .retire_tag   (retire_tag),
      .retire_flags (retire_flags),
      .retire_trap  (retire_trap),
      .retire_cause (retire_cause),
      .retire_host  (retire_host)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      div_waiting <= 1'b0;
    end else if (div_push) begin
      div_waiting <= 1'b1;
      div_index   <= push_index;
    end else if (fill) begin
      div_waiting <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Watched report
  // --------------------------------------------------------------------------
  logic                    watching;
  logic                    watch_pending;
  logic [    RQ_CNT_W-1:0] watch_ahead;
  logic [RDQ_RQ_IDX_W-1:0] watch_index;
  logic [        RQ_W-1:0] watch_report;

  wire [RQ_W-1:0] push_fields = {push_tag, push_flags, push_trap, push_cause, push_host};
  wire [RQ_W-1:0] retire_fields = {
    retire_tag, retire_flags, retire_trap, retire_cause, retire_host
  };
  wire watch_out = watching && take && watch_ahead == 0;
  wire watch_in_out = watch_ahead == 0 && u_dut.rq_out_valid_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
    end else if (watching) begin
      if (watch_out) begin
        watching <= 1'b0;
      end else if (take) begin
        watch_ahead <= watch_ahead - 1'b1;
      end
      // A complete report may have left its entry, which a later push reuses.
      if (watch_pending && fill && div_index == watch_index) begin
        watch_pending                      <= 1'b0;
        watch_report[FLAGS_LO+:RDQ_FLAG_W] <= fill_flags;
      end
      if (watch_pending && store_fill && u_dut.rq_st_fill_index == watch_index) begin
        watch_pending <= 1'b0;
      end
    end else if (push && watch) begin
      watching      <= 1'b1;
      watch_pending <= push_pending;
      watch_ahead   <= held - RQ_CNT_W'(take);
      watch_index   <= push_index;
      watch_report  <= push_fields;
    end
  end

  // --------------------------------------------------------------------------
  // Watched store placeholder
  // --------------------------------------------------------------------------
  logic                    store_watching;
  logic [    ST_CNT_W-1:0] store_ahead;
  logic [RDQ_RQ_IDX_W-1:0] store_index;

  wire store_out = store_watching && store_fill && store_ahead == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      store_watching <= 1'b0;
    end else if (store_watching) begin
      if (store_out) begin
        store_watching <= 1'b0;
      end else if (store_fill) begin
        store_ahead <= store_ahead - 1'b1;
      end
    end else if (store_push && watch_store) begin
      store_watching <= 1'b1;
      store_ahead    <= u_dut.rq_st_count_q - ST_CNT_W'(store_fill);
      store_index    <= push_index;
    end
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  logic                    hold_q;
  logic                    flow_q;
  logic [        RQ_W-1:0] retire_fields_q;

  always @(posedge clk) begin
    hold_q          <= rst_n && retire_valid && !retire_ready;
    flow_q          <= rst_n && head_complete && (!retire_valid || retire_ready);
    retire_fields_q <= retire_fields;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      // Only complete reports leave, in push order, with the divide's flags
      assert (!u_dut.rq_pop || head_complete);
      assert (!watch_out || (!watch_pending && retire_fields == watch_report));

      // An offered report stays until taken, and the next one follows at once
      assert (!hold_q || (retire_valid && retire_fields == retire_fields_q));
      assert (!flow_q || retire_valid);

      // Commit is refused exactly when 64 reports are held
      assert (rq_full == (held == RQ_CNT_W'(RDQ_RQ_DEPTH)));

      // Store placeholders complete oldest first, each one once
      assert (!store_out || u_dut.rq_st_fill_index == store_index);
      assert (!store_fill || u_dut.rq_pending[u_dut.rq_st_fill_index]);
      assert (!fill || u_dut.rq_pending[div_index]);

      // Induction strengthening: the watched entries and counters
      assert (u_dut.rq_count_q <= RQ_CNT_W'(RDQ_RQ_DEPTH));
      assert (u_dut.rq_tail_q == RDQ_RQ_IDX_W'(u_dut.rq_head_q + u_dut.rq_count_q));
      assert (u_dut.rq_st_count_q <= ST_CNT_W'(RDQ_SQ_DEPTH));
      assert (u_dut.rq_st_tail_q ==
          RDQ_SQ_IDX_W'(u_dut.rq_st_head_q + u_dut.rq_st_count_q));
      assert (held <= RQ_CNT_W'(RDQ_RQ_DEPTH));
      assert (!watching || watch_ahead < held);
      assert (!watching || !watch_in_out || (!watch_pending && u_dut.rq_out_q == watch_report));
      assert (!watching || watch_in_out || watch_index ==
          RDQ_RQ_IDX_W'(u_dut.rq_head_q + watch_ahead - u_dut.rq_out_valid_q));
      assert (!watching || watch_in_out || u_dut.rq_all[watch_index*RQ_W+:RQ_W] == watch_report);
      assert (!watching || watch_in_out || u_dut.rq_pending[watch_index] == watch_pending);
      assert (!store_watching || store_ahead < u_dut.rq_st_count_q);
      assert (!store_watching ||
          u_dut.rq_st_all[RDQ_SQ_IDX_W'(u_dut.rq_st_head_q + store_ahead)*RDQ_RQ_IDX_W+:RDQ_RQ_IDX_W]
          == store_index);
      assert (!store_watching || u_dut.rq_pending[store_index]);
      assert (!div_waiting || (u_dut.rq_pending[div_index] && in_window(div_index)));
    end
  end

  // Distance from the report head
  function automatic logic in_window(input logic [RDQ_RQ_IDX_W-1:0] index);
    in_window = RQ_CNT_W'(RDQ_RQ_IDX_W'(index - u_dut.rq_head_q)) < u_dut.rq_count_q;
  endfunction

  function automatic logic [RDQ_RQ_IDX_W-1:0] store_at(input logic [RDQ_SQ_IDX_W-1:0] place);
    store_at = u_dut.rq_st_all[RDQ_SQ_IDX_W'(u_dut.rq_st_head_q + place)*RDQ_RQ_IDX_W+:RDQ_RQ_IDX_W];
  endfunction

  // Pending entries lie inside the queue, and the waiting stores name
  // distinct pending entries in queue order, none of them the divide's.
  for (genvar entry = 0; entry < RDQ_RQ_DEPTH; entry++) begin : gen_pending
    always @(posedge clk) begin
      if (rst_n) begin
        assert (!u_dut.rq_pending[entry] || in_window(RDQ_RQ_IDX_W'(entry)));
      end
    end
  end

  for (genvar place = 0; place < RDQ_SQ_DEPTH; place++) begin : gen_store
    wire [RDQ_RQ_IDX_W-1:0] index = store_at(RDQ_SQ_IDX_W'(place));
    wire [RDQ_RQ_IDX_W-1:0] next = store_at(RDQ_SQ_IDX_W'(place + 1));
    wire                    held = ST_CNT_W'(place) < u_dut.rq_st_count_q;

    always @(posedge clk) begin
      if (rst_n) begin
        assert (!held || (u_dut.rq_pending[index] && in_window(index)));
        assert (!held || !div_waiting || index != div_index);
        if (place + 1 < RDQ_SQ_DEPTH) begin
          assert (!(ST_CNT_W'(place + 1) < u_dut.rq_st_count_q) ||
              RDQ_RQ_IDX_W'(index - u_dut.rq_head_q) < RDQ_RQ_IDX_W'(next - u_dut.rq_head_q));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
`ifdef FV_COVER
  logic watch_was_div;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_was_div <= 1'b0;
    end else if (!watching && push && watch) begin
      watch_was_div <= div_push;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (watch_out && watch_was_div && retire_flags != '0);
      cover (hold_q && take && u_dut.rq_count_q >= RQ_CNT_W'(2));
      cover (flow_q && take && u_dut.rq_pop);
      cover (store_out && store_ahead == '0 && u_dut.rq_st_count_q >= ST_CNT_W'(2));
      cover (!retire_valid && u_dut.rq_count_q >= RQ_CNT_W'(3));
      cover (fill && store_fill);
    end
  end
`endif

endmodule
