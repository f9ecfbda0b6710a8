// Prefetch unit proof harness

module mbp_pf_fv
  import mbp_pkg::*;
(
    input logic clk_i,

    input cfg_t     cfg_i,
    input logic     flush_i,
    input logic     accept_i,
    input pc_t      start_pc_i,
    input logic     straddle_i,
    input asid_t    asid_i,
    input priv_t    priv_i,
    input logic     fetch_valid_i,
    input logic     fetch_ready_i,
    input logic     squash_i,
    input ftq_ptr_t squash_first_i,
    input logic     walk_i,
    input ftq_ptr_t walk_ptr_i,
    input logic     pf_ready_i,
    input logic     watch_i
);

  localparam int unsigned FilterPtrWidth = $clog2(PfFilterEntries);

  typedef logic [FilterPtrWidth-1:0] filter_ptr_t;

  typedef struct packed {
    line_t line;
    asid_t asid;
    priv_t priv;
  } tagged_line_t;

  function automatic logic in_window(input ftq_ptr_t x, input ftq_ptr_t first,
                                     input ftq_ptr_t bound);
    ftq_ptr_t offset;
    ftq_ptr_t span;
    offset = x - first;
    span   = bound - first;
    return offset < span;
  endfunction

  function automatic logic up_to(input ftq_ptr_t x, input ftq_ptr_t first, input ftq_ptr_t bound);
    ftq_ptr_t offset;
    ftq_ptr_t span;
    offset = x - first;
    span   = bound - first;
    return offset <= span;
  endfunction

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // FTQ pointers and the registered copy write
  ftq_ptr_t    enq_q;
  ftq_ptr_t    fetch_q;
  logic        copy_valid_q;
  ftq_ptr_t    copy_ptr_q;
  logic        fetch_fire;
  ftq_ptr_t    occupancy;
  ftq_pf_enq_t enq;
  ftq_squash_t squash;

  assign fetch_fire = fetch_valid_i && fetch_ready_i;
  assign occupancy  = enq_q - fetch_q;

  always_comb begin
    enq          = '0;
    enq.valid    = copy_valid_q;
    enq.ptr      = copy_ptr_q;
    enq.start_pc = start_pc_i;
    enq.straddle = straddle_i;
    enq.asid     = asid_i;
    enq.priv     = priv_i;
    squash       = '0;
    squash.valid = squash_i;
    squash.first = squash_first_i;
    squash.last  = enq_q;
  end

  // Remember a walk removal for one cycle, because the unit sees it through the
  // enqueue pointer a cycle after the decision
  logic     walk_pend_q;
  ftq_ptr_t walk_from_q;
  ftq_ptr_t walk_to_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_pend_q <= 1'b0;
      walk_from_q <= '0;
      walk_to_q   <= '0;
    end else begin
      walk_pend_q <= walk_i;
      walk_from_q <= walk_ptr_i;
      walk_to_q   <= enq_q;
    end
  end

  // Keep the FTQ legal: fetch sends only a written entry, a squash restarts at or
  // behind the fetch pointer, a walk removal keeps the entries up to the waiting one,
  // and no block is accepted in a cycle that removes entries.
  always_comb begin
    if (rst_ni) begin
      FetchWritten_M : assume (!fetch_valid_i || fetch_q != enq_q);
      SquashBehindFetch_M :
      assume (!squash_i || (ftq_ptr_t'(fetch_q - squash_first_i) <= ftq_ptr_t'(enq_q - squash_first_i)
              && ftq_ptr_t'(enq_q - squash_first_i) <= ftq_ptr_t'(FtqDepth)));
      WalkAhead_M : assume (!walk_i || (!squash_i && up_to(walk_ptr_i, fetch_q, enq_q)));
      WalkKeepsWaiting_M : assume (!(walk_i && fetch_fire && walk_ptr_i == fetch_q));
      WalkApart_M : assume (!(walk_i && walk_pend_q));
      AcceptAlone_M :
      assume (!accept_i || (!squash_i && !walk_i && occupancy < ftq_ptr_t'(FtqDepth)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enq_q        <= '0;
      fetch_q      <= '0;
      copy_valid_q <= 1'b0;
      copy_ptr_q   <= '0;
    end else begin
      copy_valid_q <= accept_i;
      copy_ptr_q   <= enq_q;
      if (squash_i) begin
        enq_q   <= squash_first_i;
        fetch_q <= squash_first_i;
      end else begin
        enq_q   <= walk_i ? walk_ptr_i : enq_q + ftq_ptr_t'(accept_i);
        fetch_q <= fetch_q + ftq_ptr_t'(fetch_fire);
      end
    end
  end

  // Unit under proof
  logic      pf_valid;
  prefetch_t pf;
  events_t   events;

  mbp_pf u_pf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .flush_i      (flush_i),
      .enq_i        (enq),
      .enq_ptr_i    (enq_q),
      .fetch_ptr_i  (fetch_q),
      .fetch_valid_i(fetch_valid_i),
      .fetch_ready_i(fetch_ready_i),
      .squash_i     (squash),
      .pf_valid_o   (pf_valid),
      .pf_ready_i   (pf_ready_i),
      .pf_o         (pf),
      .events_o     (events)
  );

  // Removed entries: a squash now, a walk removal one cycle late
  function automatic logic removed(input ftq_ptr_t x);
    return (squash_i && in_window(x, squash_first_i, enq_q)) ||
        (walk_pend_q && in_window(x, walk_from_q, walk_to_q));
  endfunction

  // Follow the entry of each read to the port
  ftq_ptr_t load_ptr_q;
  logic     load_dead_q;
  ftq_ptr_t out_ptr_q;
  logic     out_dead_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_ptr_q  <= '0;
      load_dead_q <= 1'b0;
      out_ptr_q   <= '0;
      out_dead_q  <= 1'b0;
    end else begin
      if (u_pf.scan_read) begin
        load_ptr_q  <= u_pf.scan_q;
        load_dead_q <= removed(u_pf.scan_q);
      end else begin
        load_dead_q <= load_dead_q || removed(load_ptr_q);
      end
      if (u_pf.load_out) begin
        out_ptr_q  <= load_ptr_q;
        out_dead_q <= load_dead_q || removed(load_ptr_q);
      end else begin
        out_dead_q <= out_dead_q || removed(out_ptr_q);
      end
    end
  end

  // Watch one taken line while it is in the filter
  logic         take;
  logic         filter_clear;
  tagged_line_t taken_line;
  logic         watch_valid_q;
  tagged_line_t watch_line_q;
  filter_ptr_t  watch_slot_q;
  filter_ptr_t  watch_later_q;

  assign take = pf_valid && pf_ready_i;
  assign filter_clear = flush_i || !cfg_i.pf_en;
  assign taken_line = '{line: pf.line, asid: pf.asid, priv: pf.priv};

  always_ff @(posedge clk_i) begin
    if (!rst_ni || filter_clear) begin
      watch_valid_q <= 1'b0;
      watch_line_q  <= '0;
      watch_slot_q  <= '0;
      watch_later_q <= '0;
    end else if (take && !watch_valid_q && watch_i) begin
      watch_valid_q <= 1'b1;
      watch_line_q  <= taken_line;
      watch_slot_q  <= u_pf.filter_next_q;
      watch_later_q <= '0;
    end else if (take && watch_valid_q) begin
      watch_valid_q <= watch_later_q != filter_ptr_t'(PfFilterEntries - 1);
      watch_later_q <= watch_later_q + filter_ptr_t'(1);
    end
  end

  // Name only live, unremoved entries on the port
  RequestLive_A :
  assert property (@(posedge clk_i) !rst_ni || !pf_valid || (!out_dead_q
      && pf.ftq_idx == out_ptr_q[FtqIdxWidth-1:0]
      && in_window(
      out_ptr_q, fetch_q, walk_pend_q ? walk_to_q : enq_q
  )));

  // Never offer a line again while it is in the filter
  FilteredLineNotOffered_A :
  assert property (@(posedge clk_i) !rst_ni || !watch_valid_q || !pf_valid ||
      taken_line != watch_line_q);

  // Keep the scan pointer between the fetch and enqueue pointers
  ScanInWindow_A :
  assert property (@(posedge clk_i) !rst_ni || up_to(
      u_pf.scan_q, fetch_q, walk_pend_q ? walk_to_q : enq_q
  ));

  // Invariants that the induction needs
  Occupancy_A :
  assert property (@(posedge clk_i) !rst_ni || occupancy <= ftq_ptr_t'(FtqDepth));
  CopyBeforeEnqueue_A :
  assert property (@(posedge clk_i) !rst_ni || !copy_valid_q || copy_ptr_q + ftq_ptr_t'(1) == enq_q);
  WalkBound_A :
  assert property (@(posedge clk_i) !rst_ni || !walk_pend_q || (walk_from_q == enq_q && up_to(
      walk_from_q, fetch_q, walk_to_q
  ) && ftq_ptr_t'(walk_to_q - fetch_q) <= ftq_ptr_t'(FtqDepth)));
  LoadFollowed_A :
  assert property (@(posedge clk_i) !rst_ni || !u_pf.load_valid_q || u_pf.load_ptr_q == load_ptr_q);
  LoadLive_A :
  assert property (@(posedge clk_i) !rst_ni || !u_pf.load_valid_q || (!load_dead_q && in_window(
      load_ptr_q, fetch_q, walk_pend_q ? walk_to_q : enq_q
  )));
  OutFollowed_A :
  assert property (@(posedge clk_i) !rst_ni || !pf_valid || u_pf.out_ptr_q == out_ptr_q);
  WatchInFilter_A :
  assert property (@(posedge clk_i) !rst_ni || !watch_valid_q ||
      (u_pf.filter_valid_q[watch_slot_q] && u_pf.filter_line_q[watch_slot_q] == watch_line_q
      && u_pf.filter_next_q == watch_slot_q + watch_later_q + filter_ptr_t'(1)));


  for (genvar i = 0; i < PfFilterEntries; i++) begin : g_filter
    OutNotInFilter_A :
    assert property (@(posedge clk_i) !rst_ni || !pf_valid || !u_pf.filter_valid_q[i]
        || u_pf.filter_line_q[i] != taken_line);
  end

endmodule
