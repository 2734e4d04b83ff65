// Staging entries and placement-order ring of one write stream
//
// Each stream owns 128 die-page entries, indexed directly by {channel, die_in_channel, page[0]}, and a ring that
// holds its entries in placement order. Three pointers walk the ring: issue (next die-page to program, in order, once
// every unit is bound or padded, or for a footer die-page once its superblock's footer is released), durable (oldest
// die-page not yet programmed) and alloc. An entry is reused only after it has been released, its footer entries have
// been read and the durable pointer has passed it, so the ring never holds more than 128 entries.
// When a program fails, the next die-page of the same die and block may already be set aside in the other entry of
// the pair. We drop the failed planes from its program, and we never issue it while the earlier one is still out.
module hsw_alloc_stream_bank
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input  local_t                 query_local_i,
    output logic                   query_free_o,
    output logic                   ring_full_o,
    input  logic                   alloc_valid_i,
    input  sb_id_t                 alloc_block_i,
    input  logic   [PageWidth-1:0] alloc_page_i,
    input  logic   [NumPlanes-1:0] alloc_planes_i,
    input  logic                   alloc_footer_i,
    input  ctx_t                   alloc_ctx_i,
    input  sb_units_t              alloc_base_i,
    input  rank_t                  alloc_pad_rank_i,
    input  logic   [NumPlanes-1:0] alloc_drop_i,
    input  logic   [SbContexts-1:0] footer_ready_i,

    // Program failure of one of our die-pages, one cycle after its completion
    input  logic                   fail_valid_i,
    input  local_t                 fail_local_i,
    input  logic   [NumPlanes-1:0] fail_planes_i,
    output logic                   fail_next_bound_o,

    // Pad
    input logic   pad_valid_i,
    input local_t pad_local_i,
    input rank_t  pad_rank_i,

    // Commit
    input logic        commit_valid_i,
    input ppa_fields_t commit_ppa_i,
    input seq_t        commit_seq_i,

    // Program issue
    output logic                   issue_valid_o,
    output local_t                 issue_local_o,
    output sb_id_t                 issue_block_o,
    output logic   [PageWidth-1:0] issue_page_o,
    output logic   [NumPlanes-1:0] issue_planes_o,
    input  logic                   issue_take_i,

    // Program completion
    input  logic                   cpl_valid_i,
    input  local_t                 cpl_local_i,
    output sb_id_t                 cpl_block_o,
    output logic   [PageWidth-1:0] cpl_page_o,
    output logic   [NumPlanes-1:0] cpl_planes_o,
    output rank_t                  cpl_pad_rank_o,
    output logic                   cpl_footer_o,
    output logic   [NumPlanes-1:0] cpl_drop_o,
    input  logic                   cpl_hold_i,
    input  logic   [NumPlanes-1:0] cpl_lost_i,

    // Pins
    input  logic   pin_valid_i,
    input  local_t pin_local_i,
    input  logic   unpin_valid_i,
    input  local_t unpin_local_i,
    output logic   unpin_release_o,

    // Release engine
    input  local_t                 rel_local_i,
    output logic                   rel_programmed_o,
    output logic                   rel_released_o,
    output logic                   rel_pinned_o,
    output logic   [NumPlanes-1:0] rel_planes_o,
    output rank_t                  rel_pad_rank_o,
    input  logic                   dequeue_valid_i,
    input  local_t                 dequeue_local_i,
    input  logic                   rel_done_valid_i,
    input  local_t                 rel_done_local_i,

    // Lookup
    input  local_t                 lookup_local_i,
    output logic                   lookup_live_o,
    output sb_id_t                 lookup_block_o,
    output logic   [PageWidth-1:0] lookup_page_o,
    output logic   [NumPlanes-1:0] lookup_planes_o,
    output rank_t                  lookup_bound_o,
    output logic   [NumPlanes-1:0] lookup_held_o,

    // Beat reads, one port per channel
    input  local_t    [NumChannels-1:0]                stg_local_i,
    output logic      [NumChannels-1:0][NumPlanes-1:0] stg_planes_o,
    output rank_t     [NumChannels-1:0]                stg_pad_rank_o,
    output logic      [NumChannels-1:0]                stg_footer_o,
    output ctx_t      [NumChannels-1:0]                stg_ctx_o,
    output sb_units_t [NumChannels-1:0]                stg_base_o,
    output logic      [NumChannels-1:0]                stg_page_zero_o,

    // Footer writer
    input  local_t                 ftr_local_i,
    output logic                   ftr_footer_o,
    output ctx_t                   ftr_ctx_o,
    output sb_units_t              ftr_base_o,
    output sb_id_t                 ftr_block_o,
    output logic   [PageWidth-1:0] ftr_page_o,
    output logic   [NumPlanes-1:0] ftr_planes_o,
    output rank_t                  ftr_pad_rank_o,
    input  logic                   footed_valid_i,
    input  local_t                 footed_local_i,
    input  logic                   footed_release_i,

    // A die-page with units to re-place stops answering lookups only once they are captured and no read holds it
    output logic                   hold_footed_clear_o,
    output logic                   hold_unpin_clear_o,

    // Durability
    input  seq_t seq_next_i,
    output seq_t first_open_o,

    // First commit into a superblock
    output logic        first_valid_o,
    output sb_seq_evt_t first_o
);

  `include "hsw_assert.svh"

  localparam int unsigned PageHiWidth = PageWidth - 1;

  // Entry state
  logic      [LocalEntries-1:0]                  alloc_q;
  logic      [LocalEntries-1:0]                  issued_q;
  logic      [LocalEntries-1:0]                  programmed_q;
  logic      [LocalEntries-1:0]                  released_q;
  logic      [LocalEntries-1:0]                  passed_q;
  logic      [LocalEntries-1:0]                  queued_q;
  logic      [LocalEntries-1:0]                  footed_q;
  logic      [LocalEntries-1:0]                  footer_q;
  logic      [LocalEntries-1:0]                  hold_q;
  logic      [LocalEntries-1:0]                  lost_q;
  logic      [LocalEntries-1:0][  NumPlanes-1:0] held_planes_q;
  ctx_t      [LocalEntries-1:0]                  ctx_q;
  sb_units_t [LocalEntries-1:0]                  base_q;
  rank_t     [LocalEntries-1:0]                  bound_q;
  rank_t     [LocalEntries-1:0]                  pad_rank_q;
  logic      [LocalEntries-1:0][   PinWidth-1:0] pins_q;
  sb_id_t    [LocalEntries-1:0]                  block_q;
  logic      [LocalEntries-1:0][PageHiWidth-1:0] page_hi_q;
  logic      [LocalEntries-1:0][  NumPlanes-1:0] planes_q;
  logic      [LocalEntries-1:0][  NumPlanes-1:0] drop_q;

  // Placement-order ring
  local_t    [LocalEntries-1:0]                  ring_q;
  ring_ptr_t                                     alloc_ptr_q;
  ring_ptr_t                                     issue_ptr_q;
  ring_ptr_t                                     durable_ptr_q;

  local_t                                        commit_local;
  local_t                                        issue_local;
  local_t                                        durable_local;
  logic                                          issue_pending;
  logic                                          durable_pending;
  logic                                          durable_pass;
  logic                                          pin_up;
  logic                                          pin_down;

  assign commit_local = local_of_ppa(commit_ppa_i);

  // Allocation query
  assign query_free_o = !alloc_q[query_local_i] ||
                        (released_q[query_local_i] && passed_q[query_local_i] && footed_q[query_local_i] &&
                         !hold_q[query_local_i]);
  assign ring_full_o = (alloc_ptr_q - durable_ptr_q) == ring_ptr_t'(LocalEntries);

  // Issue head. The other entry of the pair holds the previous page of the same die; while that program is out we
  // cannot know which planes the block still has, and a failure event holds the stream for the cycle it lands.
  local_t issue_pair;
  logic   pair_out;

  assign issue_local = ring_q[issue_ptr_q[LocalWidth-1:0]];
  assign issue_pair = {issue_local[LocalWidth-1:1], !issue_local[0]};
  assign pair_out = issued_q[issue_pair] && !programmed_q[issue_pair] && (block_q[issue_pair] == block_q[issue_local]);
  assign issue_pending = issue_ptr_q != alloc_ptr_q;
  logic                   issue_ready;
  logic                   issue_valid_q;
  local_t                 issue_local_q;
  sb_id_t                 issue_block_q;
  logic   [PageWidth-1:0] issue_page_q;
  logic   [NumPlanes-1:0] issue_planes_q;

  assign issue_ready = issue_pending && !pair_out &&
                       (footer_q[issue_local] ? footer_ready_i[ctx_q[issue_local]] :
                                                (bound_q[issue_local] == pad_rank_q[issue_local]));

  // The head is registered for timing, which costs a cycle after each issue and after a failure event. Readiness only
  // grows while a die-page is the head, except for a failure that drops planes, and that event clears the register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue_ready && !issue_take_i && !fail_valid_i;
    end
  end

  // A superblock that saw a program failure gets no footer, so its footer die-pages go out with no plane and
  // complete at once. The failure may have moved slots onto the reduced mask, and rebuild scans such a superblock.
  logic [SbContexts-1:0] ctx_failed_q;
  logic                  issue_no_footer;

  assign issue_no_footer = footer_q[issue_local] && ctx_failed_q[ctx_q[issue_local]];

  always_ff @(posedge clk_i) begin
    issue_local_q  <= issue_local;
    issue_block_q  <= block_q[issue_local];
    issue_page_q   <= {page_hi_q[issue_local], issue_local[0]};
    issue_planes_q <= issue_no_footer ? '0 : (planes_q[issue_local] & ~drop_q[issue_local]);
  end

  assign issue_valid_o = issue_valid_q && !fail_valid_i;
  assign issue_local_o = issue_local_q;
  assign issue_block_o = issue_block_q;
  assign issue_page_o = issue_page_q;
  assign issue_planes_o = issue_planes_q;

  // Failure: the next page of the failed die-page, if already set aside, loses the failed planes
  local_t                 fail_pair;
  logic   [PageWidth-1:0] fail_page;
  logic   [PageWidth-1:0] pair_page;

  assign fail_pair = {fail_local_i[LocalWidth-1:1], !fail_local_i[0]};
  assign fail_page = {page_hi_q[fail_local_i], fail_local_i[0]};
  assign pair_page = {page_hi_q[fail_pair], fail_pair[0]};
  assign fail_next_bound_o = fail_valid_i && alloc_q[fail_pair] && !released_q[fail_pair] &&
                             (block_q[fail_pair] == block_q[fail_local_i]) &&
                             ({1'b0, pair_page} == ({1'b0, fail_page} + (PageWidth + 1)'(1)));

  // Completion fields
  assign cpl_block_o = block_q[cpl_local_i];
  assign cpl_page_o = {page_hi_q[cpl_local_i], cpl_local_i[0]};
  assign cpl_planes_o = planes_q[cpl_local_i];
  assign cpl_pad_rank_o = pad_rank_q[cpl_local_i];
  assign cpl_footer_o = footer_q[cpl_local_i];
  assign cpl_drop_o = drop_q[cpl_local_i];

  // Release fields
  assign rel_programmed_o = programmed_q[rel_local_i];
  assign rel_released_o = released_q[rel_local_i];
  assign rel_pinned_o = pins_q[rel_local_i] != '0;
  assign rel_planes_o = planes_q[rel_local_i];
  assign rel_pad_rank_o = pad_rank_q[rel_local_i];

  // Lookup fields. A die-page that lost planes stops answering at its completion, except for the units still held
  // on those planes. Its other units are read from the die, and once the re-placement buffer holds the rest no read
  // pins the entry again.
  assign lookup_live_o = alloc_q[lookup_local_i] && !released_q[lookup_local_i] && !lost_q[lookup_local_i];
  assign lookup_held_o = hold_q[lookup_local_i] ? held_planes_q[lookup_local_i] : '0;
  assign lookup_block_o = block_q[lookup_local_i];
  assign lookup_page_o = {page_hi_q[lookup_local_i], lookup_local_i[0]};
  assign lookup_planes_o = planes_q[lookup_local_i];
  assign lookup_bound_o = bound_q[lookup_local_i];

  // Beat-read fields
  for (genvar c = 0; c < NumChannels; c++) begin : g_stg
    assign stg_planes_o[c]   = planes_q[stg_local_i[c]];
    assign stg_pad_rank_o[c] = pad_rank_q[stg_local_i[c]];
    assign stg_footer_o[c] = footer_q[stg_local_i[c]];
    assign stg_ctx_o[c] = ctx_q[stg_local_i[c]];
    assign stg_base_o[c] = base_q[stg_local_i[c]];
    assign stg_page_zero_o[c] = (page_hi_q[stg_local_i[c]] == '0) && !stg_local_i[c][0];
  end

  // Footer writer fields
  assign ftr_footer_o = footer_q[ftr_local_i];
  assign ftr_ctx_o = ctx_q[ftr_local_i];
  assign ftr_base_o = base_q[ftr_local_i];
  assign ftr_block_o = block_q[ftr_local_i];
  assign ftr_page_o = {page_hi_q[ftr_local_i], ftr_local_i[0]};
  assign ftr_planes_o = planes_q[ftr_local_i];
  assign ftr_pad_rank_o = pad_rank_q[ftr_local_i];

  // Durable pointer passes programmed die-pages in placement order. A footer die-page holds no record, so the pointer
  // passes it once it has been issued, and the footer program adds no wait to the watermark.
  assign durable_local = ring_q[durable_ptr_q[LocalWidth-1:0]];
  assign durable_pending = durable_ptr_q != alloc_ptr_q;
  assign durable_pass = durable_pending &&
                        (programmed_q[durable_local] || (footer_q[durable_local] && issued_q[durable_local]));

  // Pin counting; a pin and an unpin of one entry in one cycle cancel
  assign pin_up = pin_valid_i && !(unpin_valid_i && (unpin_local_i == pin_local_i));
  assign pin_down = unpin_valid_i && !(pin_valid_i && (unpin_local_i == pin_local_i));
  assign unpin_release_o = pin_down && (pins_q[unpin_local_i] == PinWidth'(1)) &&
                           programmed_q[unpin_local_i] && !queued_q[unpin_local_i] &&
                           !released_q[unpin_local_i];

  // The hold ends when the footer writer has captured the units and no read holds the entry, on whichever comes last
  logic footed_now_unpin;
  assign footed_now_unpin = footed_valid_i && (footed_local_i == unpin_local_i);
  assign hold_footed_clear_o = footed_valid_i && hold_q[footed_local_i] && (pins_q[footed_local_i] == '0) &&
                               !(pin_valid_i && (pin_local_i == footed_local_i));
  assign hold_unpin_clear_o = pin_down && (pins_q[unpin_local_i] == PinWidth'(1)) && hold_q[unpin_local_i] &&
                              (footed_q[unpin_local_i] || footed_now_unpin);

  // Control state of the entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q      <= '0;
      issued_q     <= '0;
      programmed_q <= '0;
      released_q   <= '0;
      passed_q     <= '0;
      queued_q     <= '0;
      footed_q     <= '0;
      footer_q     <= '0;
      hold_q       <= '0;
      lost_q       <= '0;
      bound_q      <= '0;
      pad_rank_q   <= '0;
      pins_q       <= '0;
    end else begin
      if (alloc_valid_i) begin
        alloc_q[query_local_i]      <= 1'b1;
        issued_q[query_local_i]     <= 1'b0;
        programmed_q[query_local_i] <= 1'b0;
        released_q[query_local_i]   <= 1'b0;
        passed_q[query_local_i]     <= 1'b0;
        queued_q[query_local_i]     <= 1'b0;
        footed_q[query_local_i]     <= 1'b0;
        hold_q[query_local_i]       <= 1'b0;
        lost_q[query_local_i]       <= 1'b0;
        footer_q[query_local_i]     <= alloc_footer_i;
        bound_q[query_local_i]      <= '0;
        pad_rank_q[query_local_i]   <= alloc_pad_rank_i;
      end
      if (footed_valid_i) begin
        footed_q[footed_local_i] <= 1'b1;
        if (footed_release_i) released_q[footed_local_i] <= 1'b1;
      end
      if (commit_valid_i) bound_q[commit_local] <= bound_q[commit_local] + rank_t'(1);
      if (pad_valid_i) pad_rank_q[pad_local_i] <= pad_rank_i;
      if (issue_take_i) issued_q[issue_local] <= 1'b1;
      if (durable_pass) passed_q[durable_local] <= 1'b1;
      if (rel_done_valid_i) released_q[rel_done_local_i] <= 1'b1;
      if (dequeue_valid_i) queued_q[dequeue_local_i] <= 1'b0;
      if (cpl_valid_i) begin
        programmed_q[cpl_local_i] <= 1'b1;
        queued_q[cpl_local_i]     <= 1'b1;
        hold_q[cpl_local_i]       <= cpl_hold_i;
        lost_q[cpl_local_i]       <= cpl_lost_i != '0;
      end
      if (hold_footed_clear_o) hold_q[footed_local_i] <= 1'b0;
      if (hold_unpin_clear_o) hold_q[unpin_local_i] <= 1'b0;
      if (unpin_release_o) queued_q[unpin_local_i] <= 1'b1;
      if (pin_up) pins_q[pin_local_i] <= pins_q[pin_local_i] + PinWidth'(1);
      if (pin_down) pins_q[unpin_local_i] <= pins_q[unpin_local_i] - PinWidth'(1);
    end
  end

  // Failure flags of the contexts, cleared when a superblock's first die-page is set aside in the context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_failed_q <= '0;
    end else begin
      if (alloc_valid_i && !alloc_footer_i && (alloc_base_i == '0)) ctx_failed_q[alloc_ctx_i] <= 1'b0;
      if (fail_valid_i) ctx_failed_q[ctx_q[fail_local_i]] <= 1'b1;
    end
  end

  // Address tags
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      block_q[query_local_i] <= alloc_block_i;
      page_hi_q[query_local_i] <= alloc_page_i[PageWidth-1:1];
      planes_q[query_local_i] <= alloc_planes_i;
      drop_q[query_local_i] <= alloc_drop_i & alloc_planes_i;
      ctx_q[query_local_i] <= alloc_ctx_i;
      base_q[query_local_i] <= alloc_base_i;
      ring_q[alloc_ptr_q[LocalWidth-1:0]] <= query_local_i;
    end
    if (fail_next_bound_o) drop_q[fail_pair] <= drop_q[fail_pair] | (fail_planes_i & planes_q[fail_pair]);
    if (issue_take_i && issue_no_footer) drop_q[issue_local] <= planes_q[issue_local];
    if (cpl_valid_i) held_planes_q[cpl_local_i] <= cpl_lost_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q   <= '0;
      issue_ptr_q   <= '0;
      durable_ptr_q <= '0;
    end else begin
      if (alloc_valid_i) alloc_ptr_q <= alloc_ptr_q + ring_ptr_t'(1);
      if (issue_take_i) issue_ptr_q <= issue_ptr_q + ring_ptr_t'(1);
      if (durable_pass) durable_ptr_q <= durable_ptr_q + ring_ptr_t'(1);
    end
  end

  // First sequence of every die-page, written by its first commit
  seq_t first_seq_rdata;

  hsw_ram_1r1w #(
      .Depth(LocalEntries),
      .Width(SeqWidth)
  ) u_first_seq (
      .clk_i    (clk_i),
      .rd_req_i (durable_pending),
      .rd_addr_i(durable_local),
      .rd_data_o(first_seq_rdata),
      .wr_req_i (commit_valid_i && (bound_q[commit_local] == '0)),
      .wr_addr_i(commit_local),
      .wr_data_i(commit_seq_i)
  );

  // Lowest sequence of this stream that may still be unprogrammed. The head die-page's state is sampled in the
  // cycle its first sequence is read, and the answer is held while the head is about to be passed. A footer
  // die-page at the head holds the answer too until it is passed, because data die-pages of the next superblock may
  // sit behind it.
  logic state_idle_q;
  logic state_open_q;
  seq_t seq_next_q;
  seq_t first_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_idle_q <= 1'b0;
      state_open_q <= 1'b0;
      seq_next_q   <= '0;
      first_open_q <= SeqWidth'(1);
    end else begin
      state_idle_q <= !durable_pending || ((bound_q[durable_local] == '0) && !footer_q[durable_local]);
      state_open_q <= durable_pending && (bound_q[durable_local] != '0) && !programmed_q[durable_local];
      seq_next_q <= seq_next_i;
      if (state_idle_q) begin
        first_open_q <= seq_next_q;
      end else if (state_open_q) begin
        first_open_q <= first_seq_rdata;
      end
    end
  end

  assign first_open_o = first_open_q;

  // Superblock of the latest commit, for first-commit events
  logic        commit_q;
  sb_id_t      commit_sb_q;
  seq_t        commit_seq_q;
  logic        current_valid_q;
  sb_id_t      current_sb_q;
  logic        new_sb;
  logic        first_valid_q;
  sb_seq_evt_t first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q        <= 1'b0;
      current_valid_q <= 1'b0;
      first_valid_q   <= 1'b0;
    end else begin
      commit_q      <= commit_valid_i;
      first_valid_q <= commit_q && new_sb;
      if (commit_q) current_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_valid_i) begin
      commit_sb_q  <= commit_ppa_i.block;
      commit_seq_q <= commit_seq_i;
    end
    if (commit_q) begin
      current_sb_q  <= commit_sb_q;
      first_q.sb    <= commit_sb_q;
      first_q.seq   <= commit_seq_q;
    end
  end

  assign new_sb = !current_valid_q || (commit_sb_q != current_sb_q);
  assign first_valid_o = first_valid_q;
  assign first_o = first_q;

  // Checks
  `HSW_ASSERT(AllocFree, alloc_valid_i |-> query_free_o && !ring_full_o)
  `HSW_ASSERT(AllocPlanes, alloc_valid_i |-> alloc_planes_i != '0)
  `HSW_ASSERT(AllocUnpinned, alloc_valid_i |-> pins_q[query_local_i] == '0)
  `HSW_ASSERT(AllocPage, alloc_valid_i |-> alloc_page_i[0] == query_local_i[0])
  `HSW_ASSERT(
      CommitTarget,
      commit_valid_i |-> alloc_q[commit_local] && !issued_q[commit_local] && !released_q[commit_local] && (block_q[commit_local] == commit_ppa_i.block) && (page_hi_q[commit_local] == commit_ppa_i.page[PageWidth-1:1]))
  `HSW_ASSERT(CommitInOrder,
              commit_valid_i |-> planes_q[commit_local][commit_ppa_i.plane] && (unit_rank(
              planes_q[commit_local], commit_ppa_i.plane, commit_ppa_i.unit
              ) == bound_q[commit_local]))
  `HSW_ASSERT(CommitNotPadded, commit_valid_i |-> bound_q[commit_local] < pad_rank_q[commit_local])
  `HSW_ASSERT(
      PadTarget,
      pad_valid_i |-> alloc_q[pad_local_i] && !issued_q[pad_local_i] && (pad_rank_i != '0) && (pad_rank_i < pad_rank_q[pad_local_i]))
  `HSW_ASSERT(IssueOnce, issue_take_i |-> issue_valid_o && !issued_q[issue_local])
  `HSW_ASSERT(
      CompleteIssued,
      cpl_valid_i |-> alloc_q[cpl_local_i] && issued_q[cpl_local_i] && !programmed_q[cpl_local_i])
  `HSW_ASSERT(CompleteNotQueued, cpl_valid_i |-> !queued_q[cpl_local_i])
  `HSW_ASSERT(PinLive, pin_valid_i |-> alloc_q[pin_local_i] && (!released_q[pin_local_i] || hold_q[pin_local_i]))
  // Once a die-page that lost planes is footed, its units are answered by the re-placement buffer or the die, so its
  // pins only drain and its hold ends
  `HSW_ASSERT(PinLostUnfooted, pin_valid_i && lost_q[pin_local_i] |-> hold_q[pin_local_i] && !footed_q[pin_local_i])
  `HSW_ASSERT(HoldLost, (hold_q & ~lost_q) == '0)
  `HSW_ASSERT(HoldNotFree, alloc_valid_i |-> !hold_q[query_local_i])
  `HSW_ASSERT(PinNoOverflow, pin_up |-> pins_q[pin_local_i] != '1)
  `HSW_ASSERT(UnpinHeld, pin_down |-> pins_q[unpin_local_i] != '0)
  `HSW_ASSERT(
      ReleaseProgrammed,
      rel_done_valid_i |-> programmed_q[rel_done_local_i] && !released_q[rel_done_local_i] && ((pins_q[rel_done_local_i] == '0) || hold_q[rel_done_local_i]))
  `HSW_ASSERT(RingOrder, (alloc_ptr_q - issue_ptr_q) <= (alloc_ptr_q - durable_ptr_q))
  `HSW_ASSERT(FootedOnce, footed_valid_i |-> alloc_q[footed_local_i] && programmed_q[footed_local_i] &&
                          !footed_q[footed_local_i])
  `HSW_ASSERT(FooterNotCommitted, commit_valid_i |-> !footer_q[commit_local])
  `HSW_ASSERT(FooterNotPadded, pad_valid_i |-> !footer_q[pad_local_i])
  `HSW_ASSERT(FailNoAlloc, fail_valid_i |-> !alloc_valid_i)
  `HSW_ASSERT(FailProgrammed, fail_valid_i |-> alloc_q[fail_local_i] && programmed_q[fail_local_i])
  `HSW_ASSERT(FailNextNotIssued, fail_next_bound_o |-> !issued_q[fail_pair])
  `HSW_ASSERT(IssueAfterPair, issue_take_i |-> !pair_out)
  `HSW_ASSERT(IssueHeadRegistered, issue_take_i |-> (issue_local_q == issue_local) && issue_ready)
  `HSW_ASSERT(NoFooterWithoutPlanes, issue_take_i && issue_no_footer |-> issue_planes_o == '0)

endmodule
