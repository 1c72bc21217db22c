// ============================================================================
// rdq_rf_sq.v : store queue, 8 entries, sent in order after commit
// ============================================================================

module rdq_rf_sq (
    clk,
    rst_n,
    iss_st_alloc,
    iss_st_addr,
    iss_st_size,
    iss_st_commit,
    iss_st_data,
    iss_st_par,
    iss_flush,
    rf_sq_full,
    sq_probe_addr,
    sq_probe_size,
    sq_overlap,
    sq_leave,
    sq_send_valid,
    sq_send_addr,
    sq_send_size,
    sq_send_data,
    sq_send_par,
    sq_send_bad,
    sq_drop,
    sq_head_data,
    sq_head_bad,
    sq_take,
    sq_accept
);

  `include "rdq_defs.vh"

  localparam integer SQ_PTR_W = RDQ_SQ_IDX_W + 1;
  localparam [SQ_PTR_W-1:0] SQ_PTR_FULL = {1'b1, {RDQ_SQ_IDX_W{1'b0}}};

  // Only address bits 3:2 differ inside one 16-byte block
  localparam integer SQ_BLOCK_LO = 4;
  localparam integer SQ_WORD_LO = 2;

  input wire clk;
  input wire rst_n;

  // Issue and commit
  input wire iss_st_alloc;
  input wire [RDQ_ADDR_W-1:0] iss_st_addr;
  input wire [RDQ_MSIZE_W-1:0] iss_st_size;
  input wire iss_st_commit;
  input wire [RDQ_DATA_W-1:0] iss_st_data;
  input wire [RDQ_PAR_W-1:0] iss_st_par;
  input wire iss_flush;
  output wire rf_sq_full;

  // Overlap probe of an allocating load
  input wire [RDQ_ADDR_W-1:SQ_WORD_LO] sq_probe_addr;
  input wire [RDQ_MSIZE_W-1:0] sq_probe_size;
  output wire [RDQ_SQ_DEPTH-1:0] sq_overlap;
  output wire [RDQ_SQ_DEPTH-1:0] sq_leave;

  // Oldest committed store not yet offered
  output wire sq_send_valid;
  output wire [RDQ_ADDR_W-1:0] sq_send_addr;
  output wire [RDQ_MSIZE_W-1:0] sq_send_size;
  output wire [RDQ_DATA_W-1:0] sq_send_data;
  output wire [RDQ_PAR_W-1:0] sq_send_par;
  output wire sq_send_bad;
  output wire sq_drop;

  // Oldest store, the held copy of an offered one
  output wire [RDQ_DATA_W-1:0] sq_head_data;
  output wire [RDQ_PAR_W-1:0] sq_head_bad;

  // Taken into the request register, and left the queue
  input wire sq_take;
  input wire sq_accept;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  // Entries from head to send are offered at the port, send to commit are
  // committed and waiting, and commit to tail are not committed yet. A store
  // that fails its data check at send is dropped once it is the oldest, and
  // then moves send and head together.
  reg  [SQ_PTR_W-1:0] sq_head_q;
  reg  [SQ_PTR_W-1:0] sq_send_q;
  reg  [SQ_PTR_W-1:0] sq_commit_q;
  reg  [SQ_PTR_W-1:0] sq_tail_q;

  wire                sq_alloc = iss_st_alloc && !iss_flush;
  wire [SQ_PTR_W-1:0] sq_commit_next = sq_commit_q + {{RDQ_SQ_IDX_W{1'b0}}, iss_st_commit};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_head_q   <= {SQ_PTR_W{1'b0}};
      sq_send_q   <= {SQ_PTR_W{1'b0}};
      sq_commit_q <= {SQ_PTR_W{1'b0}};
      sq_tail_q   <= {SQ_PTR_W{1'b0}};
    end else begin
      if (sq_accept) begin
        sq_head_q <= sq_head_q + 1'b1;
      end
      if (sq_take || sq_drop) begin
        sq_send_q <= sq_send_q + 1'b1;
      end
      sq_commit_q <= sq_commit_next;

      // A trap drops every store that has not committed
      if (iss_flush) begin
        sq_tail_q <= sq_commit_next;
      end else if (iss_st_alloc) begin
        sq_tail_q <= sq_tail_q + 1'b1;
      end
    end
  end

  assign rf_sq_full    = ((sq_tail_q ^ sq_head_q) == SQ_PTR_FULL);
  assign sq_send_valid = (sq_send_q != sq_commit_q);
  assign sq_drop       = sq_send_valid && sq_send_bad && (sq_send_q == sq_head_q);

  wire [RDQ_SQ_IDX_W-1:0] sq_head_index = sq_head_q[RDQ_SQ_IDX_W-1:0];
  wire [RDQ_SQ_IDX_W-1:0] sq_send_index = sq_send_q[RDQ_SQ_IDX_W-1:0];
  wire [RDQ_SQ_IDX_W-1:0] sq_commit_index = sq_commit_q[RDQ_SQ_IDX_W-1:0];
  wire [RDQ_SQ_IDX_W-1:0] sq_tail_index = sq_tail_q[RDQ_SQ_IDX_W-1:0];

  // --------------------------------------------------------------------------
  // Probe block
  // --------------------------------------------------------------------------
  // Accesses are aligned to their size, so two of them overlap exactly when
  // they share the 16-byte block and agree on the word bits that neither
  // size covers.
  reg [1:0] sq_probe_words;

  always @* begin
    case (sq_probe_size)
      RDQ_MSIZE_4: sq_probe_words = 2'b11;
      RDQ_MSIZE_8: sq_probe_words = 2'b10;
      default:     sq_probe_words = 2'b00;
    endcase
  end

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------
  wire [ RDQ_SQ_DEPTH*RDQ_ADDR_W-1:0] sq_addr_all;
  wire [RDQ_SQ_DEPTH*RDQ_MSIZE_W-1:0] sq_size_all;
  wire [ RDQ_SQ_DEPTH*RDQ_DATA_W-1:0] sq_data_all;
  wire [  RDQ_SQ_DEPTH*RDQ_PAR_W-1:0] sq_par_all;
  wire [  RDQ_SQ_DEPTH*RDQ_PAR_W-1:0] sq_bad_all;

  genvar entry;
  generate
    for (entry = 0; entry < RDQ_SQ_DEPTH; entry = entry + 1) begin : gen_entry
      reg                    valid_q;
      reg                    done_q;
      reg  [ RDQ_ADDR_W-1:0] addr_q;
      reg  [RDQ_MSIZE_W-1:0] size_q;
      reg  [ RDQ_DATA_W-1:0] data_q;
      reg  [  RDQ_PAR_W-1:0] par_q;
      reg  [            1:0] words;

      wire                   alloc_hit = sq_alloc && (sq_tail_index == entry);
      wire                   commit_hit = iss_st_commit && (sq_commit_index == entry);
      wire                   leave_hit = sq_accept && (sq_head_index == entry);

      // Valid and committed flags
      // A trap clears an entry that has not committed. alloc_hit is low in a
      // trap cycle, so one test with alloc_hit as the value covers both.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          done_q  <= 1'b0;
        end else if (leave_hit) begin
          valid_q <= 1'b0;
          done_q  <= 1'b0;
        end else if (commit_hit) begin
          done_q <= 1'b1;
        end else if ((iss_flush && !done_q) || alloc_hit) begin
          valid_q <= alloc_hit;
        end
      end

      // Address at issue, data at commit
      always @(posedge clk) begin
        if (alloc_hit) begin
          addr_q <= iss_st_addr;
          size_q <= iss_st_size;
        end
        if (commit_hit) begin
          data_q <= iss_st_data;
          par_q  <= iss_st_par;
        end
      end

      always @* begin
        case (size_q)
          RDQ_MSIZE_4: words = 2'b11;
          RDQ_MSIZE_8: words = 2'b10;
          default:     words = 2'b00;
        endcase
      end

      // A store that leaves in this cycle no longer blocks the probing load
      assign sq_overlap[entry] = valid_q && !leave_hit &&
          (addr_q[RDQ_ADDR_W-1:SQ_BLOCK_LO] == sq_probe_addr[RDQ_ADDR_W-1:SQ_BLOCK_LO]) &&
          (((addr_q[SQ_BLOCK_LO-1:SQ_WORD_LO] ^ sq_probe_addr[SQ_BLOCK_LO-1:SQ_WORD_LO]) &
            words & sq_probe_words) == 2'b00);
      assign sq_leave[entry] = leave_hit;

      assign sq_addr_all[entry*RDQ_ADDR_W+:RDQ_ADDR_W] = addr_q;
      assign sq_size_all[entry*RDQ_MSIZE_W+:RDQ_MSIZE_W] = size_q;
      assign sq_data_all[entry*RDQ_DATA_W+:RDQ_DATA_W] = data_q;
      assign sq_par_all[entry*RDQ_PAR_W+:RDQ_PAR_W] = par_q;

      // Word parity of every entry, ahead of the head select, so the head's
      // check does not wait for the wide data select
      genvar word;
      for (word = 0; word < RDQ_PAR_W; word = word + 1) begin : gen_bad
        assign sq_bad_all[entry*RDQ_PAR_W+word] = ^{data_q[word*RDQ_WORD_W+:RDQ_WORD_W], par_q[word]};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Send entry
  // --------------------------------------------------------------------------
  // Words above the access size leave as 0 with parity 0.
  wire [ RDQ_PAR_W-1:0] sq_send_words;
  wire [RDQ_DATA_W-1:0] sq_send_mask;
  wire [RDQ_DATA_W-1:0] sq_send_raw = sq_data_all[sq_send_index*RDQ_DATA_W+:RDQ_DATA_W];
  wire [ RDQ_PAR_W-1:0] sq_send_raw_par = sq_par_all[sq_send_index*RDQ_PAR_W+:RDQ_PAR_W];

  assign sq_send_addr  = sq_addr_all[sq_send_index*RDQ_ADDR_W+:RDQ_ADDR_W];
  assign sq_send_size  = sq_size_all[sq_send_index*RDQ_MSIZE_W+:RDQ_MSIZE_W];
  assign sq_send_words = sq_word_enable(sq_send_size);
  assign sq_send_mask  = sq_data_mask(sq_send_words);
  assign sq_send_data  = sq_send_raw & sq_send_mask;
  assign sq_send_par   = sq_send_raw_par & sq_send_words;
  assign sq_send_bad   = |(sq_bad_all[sq_send_index*RDQ_PAR_W+:RDQ_PAR_W] & sq_send_words);

  // --------------------------------------------------------------------------
  // Head entry
  // --------------------------------------------------------------------------
  wire [RDQ_PAR_W-1:0] sq_head_words = sq_word_enable(
      sq_size_all[sq_head_index*RDQ_MSIZE_W+:RDQ_MSIZE_W]
  );

  assign sq_head_data = sq_data_all[sq_head_index*RDQ_DATA_W+:RDQ_DATA_W] & sq_data_mask(
      sq_head_words
  );
  assign sq_head_bad = sq_bad_all[sq_head_index*RDQ_PAR_W+:RDQ_PAR_W] & sq_head_words;

  // --------------------------------------------------------------------------
  // Word helpers
  // --------------------------------------------------------------------------
  function automatic [RDQ_PAR_W-1:0] sq_word_enable;
    input [RDQ_MSIZE_W-1:0] size;
    begin
      case (size)
        RDQ_MSIZE_4: sq_word_enable = 4'b0001;
        RDQ_MSIZE_8: sq_word_enable = 4'b0011;
        default:     sq_word_enable = 4'b1111;
      endcase
    end
  endfunction

  function automatic [RDQ_DATA_W-1:0] sq_data_mask;
    input [RDQ_PAR_W-1:0] words;
    integer word;
    begin
      for (word = 0; word < RDQ_PAR_W; word = word + 1) begin
        sq_data_mask[word*RDQ_WORD_W+:RDQ_WORD_W] = {RDQ_WORD_W{words[word]}};
      end
    end
  endfunction

endmodule
