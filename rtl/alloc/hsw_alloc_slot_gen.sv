// Slot generator and pad engine of one write stream
//
// The generator walks its open superblock in placement order, one die-page per cycle, skipping channels and dies not
// in use and bad planes. A data die-page is published only once its staging entry has been allocated, and its slots
// are handed out from a queue of die-page descriptors. At the first die-page that no longer fits the data capacity the
// walk turns into the footer area and allocates footer entries, which are never published. The last footer entry
// keeps only the planes that hold footer units, and die-pages past it stay erased.
// When the next superblock is pre-opened, the walk moves on to it without a gap. A pad request holds new
// reservations, waits until no slot of the stream is reserved, then fills the rest of the partly bound head die-page
// with pad units.
// A program failure drops its planes from the superblock two pages on (the next page of that die may already be set
// aside), and if the next page of the die is not set aside yet, it is set aside with the failed planes and told not
// to program them. Slots follow the reduced mask, but the end of the data die-pages stays where the mask at open put
// it, so it never depends on how far the walk had got when the failure came.
module hsw_alloc_slot_gen
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               enable_i,
    input logic [        3:0] channels_i,
    input logic [        3:0] dies_i,
    input logic [PageWidth:0] pages_i,

    // Superblocks from the opener
    output logic          want_sb_o,
    input  logic          ctx_free_i,
    input  logic          install_valid_i,
    input  sb_id_t        install_sb_i,
    input  bad_mask_t     install_bad_i,
    input  sb_units_t     install_capacity_i,
    input  footer_units_t install_footer_i,
    input  ctx_t          install_ctx_i,

    // Staging entry allocation
    output local_t                 query_local_o,
    input  logic                   query_free_i,
    input  logic                   ring_full_i,
    output logic                   alloc_valid_o,
    output sb_id_t                 alloc_block_o,
    output logic   [PageWidth-1:0] alloc_page_o,
    output logic   [NumPlanes-1:0] alloc_planes_o,
    output logic                   alloc_footer_o,
    output sb_units_t              alloc_base_o,
    output rank_t                  alloc_pad_rank_o,
    output logic   [NumPlanes-1:0] alloc_drop_o,

    // Program failure in this stream, one cycle after its completion
    input logic                   fail_valid_i,
    input sb_id_t                 fail_sb_i,
    input die_t                   fail_die_i,
    input logic   [NumPlanes-1:0] fail_planes_i,
    input logic                   fail_next_bound_i,

    // Walk events of the current superblock
    output ctx_t walk_ctx_o,
    output logic data_end_o,
    output logic footer_end_o,

    // Published slots
    output logic [SlotCountWidth-1:0] slot_count_o,
    output ppa_t                      slot_ppa_o,
    input  logic                      slot_pop_i,

    // Pad
    input  logic   pad_req_i,
    output logic   slot_hold_o,
    input  logic   slot_busy_i,
    output logic   pad_valid_o,
    output local_t pad_local_o,
    output rank_t  pad_rank_o
);

  `include "hsw_assert.svh"

  localparam int unsigned DescDepth = 16;
  localparam int unsigned PublishLimit = (1 << SlotCountWidth) - 1 - DiePageUnits;
  localparam int unsigned SettleCycles = 2;

  // Open and pre-opened superblocks
  logic                              current_valid_q;
  sb_id_t                            current_sb_q;
  bad_mask_t                         current_bad_q;
  sb_units_t                         current_capacity_q;
  footer_units_t                     current_footer_q;
  ctx_t                              current_ctx_q;
  logic                              next_valid_q;
  bad_mask_t                         deferred_q;
  sb_id_t                            next_sb_q;
  bad_mask_t                         next_bad_q;
  sb_units_t                         next_capacity_q;
  footer_units_t                     next_footer_q;
  ctx_t                              next_ctx_q;

  // Walk position
  logic      [          PageWidth:0] page_q;
  logic      [DieInChannelWidth-1:0] die_q;
  logic      [     ChannelWidth-1:0] channel_q;
  sb_units_t                         placed_q;
  sb_units_t                         open_placed_q;
  bad_mask_t                         current_open_bad_q;
  logic                              placed_any_q;
  logic                              footer_mode_q;
  sb_units_t                         footer_placed_q;

  die_t                              die;
  logic      [        NumPlanes-1:0] good;
  rank_t                             page_units;
  logic                              past_end;
  logic                              in_footer;
  logic                              data_end;
  logic                              exhausted;
  logic                              skip;
  logic                              candidate;
  logic                              advance;
  logic                              last_channel;
  logic                              last_die;

  assign die = {die_q, channel_q};
  assign good = ~current_bad_q[die*NumPlanes+:NumPlanes];
  assign page_units = unit_total(good);
  assign past_end = page_q >= pages_i;
  logic      [        NumPlanes-1:0] open_good;
  rank_t                             open_units;

  assign open_good = ~current_open_bad_q[die*NumPlanes+:NumPlanes];
  assign open_units = unit_total(open_good);
  assign in_footer = (open_good != '0) && ((open_placed_q + sb_units_t'(open_units)) > current_capacity_q);
  logic footer_full;

  assign footer_full = footer_mode_q && (footer_placed_q >= sb_units_t'(current_footer_q));
  assign data_end = current_valid_q && !footer_mode_q && (past_end || in_footer);
  assign exhausted = current_valid_q && footer_mode_q && past_end;
  // The walk stands still in the cycle a failure lands, so the pair check in the bank sees a settled entry
  assign skip = current_valid_q && !past_end && !data_end && ((good == '0) || footer_full) && !fail_valid_i;
  assign candidate = current_valid_q && !past_end && !data_end && (good != '0) && !footer_full && !fail_valid_i;
  assign last_channel = ({1'b0, channel_q} + 4'd1) >= channels_i;
  assign last_die = ({1'b0, die_q} + 4'd1) >= dies_i;

  // Descriptor queue and published count
  logic                            desc_push_ready;
  logic                            desc_valid;
  logic                            desc_pop;
  slot_desc_t                      desc_head;
  slot_desc_t                      desc_new;
  logic       [SlotCountWidth-1:0] count_q;
  rank_t                           head_rank_q;
  rank_t                           head_units;
  logic                            head_last;
  logic                            pad_fire;

  assign query_local_o = {channel_q, die_q, page_q[0]};
  logic data_alloc;
  sb_units_t footer_left;

  assign alloc_valid_o = enable_i && candidate && query_free_i && !ring_full_i &&
                         (footer_mode_q || (desc_push_ready && (count_q <= SlotCountWidth'(PublishLimit))));
  assign data_alloc = alloc_valid_o && !footer_mode_q;
  assign advance = skip || alloc_valid_o;
  assign alloc_block_o = current_sb_q;
  assign alloc_page_o = page_q[PageWidth-1:0];
  assign alloc_footer_o = footer_mode_q;
  assign alloc_drop_o = deferred_q[die*NumPlanes+:NumPlanes];
  assign alloc_base_o = footer_mode_q ? footer_placed_q : placed_q;

  // Footer units of a footer die-page. The last one programs only the planes they need, padded after them.
  assign footer_left = sb_units_t'(current_footer_q) - footer_placed_q;
  always_comb begin
    alloc_pad_rank_o = page_units;
    alloc_planes_o   = good;
    if (footer_mode_q && (footer_left < sb_units_t'(page_units))) begin
      alloc_pad_rank_o = rank_t'(footer_left);
      alloc_planes_o   = first_planes(good, 3'((footer_left + sb_units_t'(UnitsPerPage - 1)) >> UnitWidth));
    end
  end

  assign walk_ctx_o = current_ctx_q;
  assign data_end_o = data_end;
  assign footer_end_o = exhausted;
  assign want_sb_o = enable_i && !(current_valid_q && next_valid_q) && ctx_free_i;

  assign desc_new = '{sb: current_sb_q, page: page_q[PageWidth-1:0], die: die, planes: good};

  hsw_fifo #(
      .Width($bits(slot_desc_t)),
      .Depth(DescDepth)
  ) u_desc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(data_alloc),
      .push_ready_o(desc_push_ready),
      .push_data_i (desc_new),
      .pop_valid_o (desc_valid),
      .pop_ready_i (desc_pop),
      .pop_data_o  (desc_head),
      .count_o     ()
  );

  assign head_units = unit_total(desc_head.planes);
  assign head_last = (head_rank_q + rank_t'(1)) == head_units;
  assign desc_pop = (slot_pop_i && head_last) || pad_fire;

  assign slot_count_o = count_q;
  assign slot_ppa_o = {
    desc_head.sb,
    desc_head.page,
    desc_head.die,
    nth_plane(desc_head.planes, head_rank_q[3:2]),
    head_rank_q[1:0]
  };

  // Walk and superblock hand-over
  logic      current_valid_d;
  sb_id_t    current_sb_d;
  bad_mask_t current_bad_d;
  sb_units_t current_capacity_d;
  footer_units_t current_footer_d;
  ctx_t      current_ctx_d;
  logic      next_valid_d;
  sb_id_t    next_sb_d;
  bad_mask_t next_bad_d;
  sb_units_t next_capacity_d;
  footer_units_t next_footer_d;
  ctx_t      next_ctx_d;
  bad_mask_t deferred_d;
  bad_mask_t current_open_bad_d;

  // Failure in the open superblock: the failed planes leave the layout from page p + 2 on
  logic      fail_here;
  bad_mask_t fail_bits;

  assign fail_here = fail_valid_i && current_valid_q && (fail_sb_i == current_sb_q);
  assign fail_bits = bad_mask_t'(fail_planes_i) << (fail_die_i * NumPlanes);

  always_comb begin
    current_valid_d    = current_valid_q;
    current_sb_d       = current_sb_q;
    current_bad_d      = current_bad_q;
    current_capacity_d = current_capacity_q;
    current_footer_d   = current_footer_q;
    current_ctx_d      = current_ctx_q;
    next_valid_d       = next_valid_q;
    next_sb_d          = next_sb_q;
    next_bad_d         = next_bad_q;
    next_capacity_d    = next_capacity_q;
    next_footer_d      = next_footer_q;
    next_ctx_d         = next_ctx_q;
    deferred_d         = deferred_q;
    current_open_bad_d = current_open_bad_q;
    // A die-page set aside with deferred planes moves them into the bad mask, since the next visit is past p + 1
    if (advance) begin
      current_bad_d = current_bad_d | (deferred_q & (bad_mask_t'({NumPlanes{1'b1}}) << (die * NumPlanes)));
      deferred_d    = deferred_q & ~(bad_mask_t'({NumPlanes{1'b1}}) << (die * NumPlanes));
    end
    if (fail_here) begin
      if (fail_next_bound_i) current_bad_d = current_bad_d | fail_bits;
      else deferred_d = deferred_d | fail_bits;
    end
    if (footer_end_o) begin
      current_valid_d    = next_valid_q;
      current_sb_d       = next_sb_q;
      current_bad_d      = next_bad_q;
      current_open_bad_d = next_bad_q;
      current_capacity_d = next_capacity_q;
      current_footer_d   = next_footer_q;
      current_ctx_d      = next_ctx_q;
      next_valid_d       = 1'b0;
      deferred_d         = '0;
    end
    if (install_valid_i && !current_valid_d) begin
      current_valid_d    = 1'b1;
      current_sb_d       = install_sb_i;
      current_bad_d      = install_bad_i;
      current_open_bad_d = install_bad_i;
      current_capacity_d = install_capacity_i;
      current_footer_d   = install_footer_i;
      current_ctx_d      = install_ctx_i;
      deferred_d         = '0;
    end else if (install_valid_i) begin
      next_valid_d    = 1'b1;
      next_sb_d       = install_sb_i;
      next_bad_d      = install_bad_i;
      next_capacity_d = install_capacity_i;
      next_footer_d   = install_footer_i;
      next_ctx_d      = install_ctx_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      next_valid_q    <= 1'b0;
      deferred_q      <= '0;
      open_placed_q   <= '0;
      page_q          <= '0;
      die_q           <= '0;
      channel_q       <= '0;
      placed_q        <= '0;
      placed_any_q    <= 1'b0;
      footer_mode_q   <= 1'b0;
      footer_placed_q <= '0;
    end else begin
      current_valid_q <= current_valid_d;
      next_valid_q    <= next_valid_d;
      deferred_q      <= deferred_d;
      if (exhausted) begin
        page_q       <= '0;
        die_q        <= '0;
        channel_q    <= '0;
        placed_q     <= '0;
        open_placed_q <= '0;
        placed_any_q <= 1'b0;
        footer_mode_q <= 1'b0;
        footer_placed_q <= '0;
      end else if (data_end) begin
        footer_mode_q <= 1'b1;
      end else if (advance) begin
        if (data_alloc) begin
          placed_q     <= placed_q + sb_units_t'(page_units);
          placed_any_q <= 1'b1;
        end
        if (!footer_mode_q) open_placed_q <= open_placed_q + sb_units_t'(open_units);
        if (alloc_valid_o && footer_mode_q) footer_placed_q <= footer_placed_q + sb_units_t'(page_units);
        if (last_channel) begin
          channel_q <= '0;
          if (last_die) begin
            die_q  <= '0;
            page_q <= page_q + 1'b1;
          end else begin
            die_q <= die_q + 1'b1;
          end
        end else begin
          channel_q <= channel_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    current_sb_q       <= current_sb_d;
    current_bad_q      <= current_bad_d;
    current_open_bad_q <= current_open_bad_d;
    current_capacity_q <= current_capacity_d;
    current_footer_q   <= current_footer_d;
    current_ctx_q      <= current_ctx_d;
    next_sb_q          <= next_sb_d;
    next_bad_q         <= next_bad_d;
    next_capacity_q    <= next_capacity_d;
    next_footer_q      <= next_footer_d;
    next_ctx_q         <= next_ctx_d;
  end

  // Pad engine
  typedef enum logic [1:0] {
    PadIdle,
    PadSettle,
    PadWait,
    PadDone
  } pad_state_e;

  pad_state_e       pad_state_q;
  logic       [1:0] settle_q;
  rank_t            pad_units;

  assign pad_units = head_units - head_rank_q;
  logic pad_quiet;

  // The last reserved slot may be popped in the cycle busy drops, so we also wait for a cycle without a pop
  assign pad_quiet = (pad_state_q == PadWait) && !slot_busy_i && !slot_pop_i;
  assign pad_fire = pad_quiet && desc_valid && (head_rank_q != '0);
  assign slot_hold_o = pad_state_q != PadIdle;
  assign pad_valid_o = pad_fire;
  assign pad_local_o = {
    desc_head.die[ChannelWidth-1:0], desc_head.die[DieWidth-1-:DieInChannelWidth], desc_head.page[0]
  };
  assign pad_rank_o = head_rank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_state_q <= PadIdle;
      settle_q    <= '0;
    end else begin
      unique case (pad_state_q)
        PadIdle: begin
          if (pad_req_i && desc_valid && (head_rank_q != '0)) begin
            pad_state_q <= PadSettle;
            settle_q    <= 2'(SettleCycles - 1);
          end
        end
        PadSettle: begin
          if (settle_q == '0) pad_state_q <= PadWait;
          else settle_q <= settle_q - 1'b1;
        end
        PadWait: begin
          if (pad_quiet) pad_state_q <= PadDone;
        end
        PadDone: pad_state_q <= PadIdle;
        default: pad_state_q <= PadIdle;
      endcase
    end
  end

  // Head position and published count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_rank_q <= '0;
      count_q     <= '0;
    end else begin
      if (pad_fire || (slot_pop_i && head_last)) begin
        head_rank_q <= '0;
      end else if (slot_pop_i) begin
        head_rank_q <= head_rank_q + rank_t'(1);
      end
      count_q <= count_q + (data_alloc ? SlotCountWidth'(page_units) : '0) -
                 (slot_pop_i ? SlotCountWidth'(1) : '0) - (pad_fire ? SlotCountWidth'(pad_units) : '0);
    end
  end

  // Checks
  `HSW_ASSERT(PopPublished, slot_pop_i |-> desc_valid && (count_q != '0))
  `HSW_ASSERT(PopNotWhilePadding, slot_pop_i |-> !pad_fire)
  `HSW_ASSERT(NoInstallWhenFull, install_valid_i |-> !(current_valid_q && next_valid_q))
  `HSW_ASSERT(ExhaustedAfterData, exhausted |-> placed_any_q)
  `HSW_ASSERT(DataEndAfterData, data_end |-> placed_any_q)
  `HSW_ASSERT(HoldQuiet, (pad_state_q == PadDone) |-> !slot_pop_i)
  `HSW_ASSERT(FailStill, fail_valid_i |-> !advance)
  `HSW_ASSERT(DeferredOnlyOpen, (deferred_q != '0) |-> current_valid_q)
  `HSW_ASSERT_KNOWN(PopKnown, slot_pop_i)

endmodule
