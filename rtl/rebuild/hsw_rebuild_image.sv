// Footer images of the replayed superblocks
//
// We take the superblocks in the order the footer step picked them and build a footer image of each whose footer
// did not read whole, in the 16 MiB area the pick names. The area is zero-filled first, then the die walker reads
// every plane of every die, each up to its own first erased or torn page, and each unit's spare becomes the entry of
// its slot. A plane whose page 0 does not carry the superblock's header was bad before this life and is dropped
// there. Slots follow placement order over every plane of the dies in use, whatever the loaded bad-block table says.
module hsw_rebuild_image
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 start_i,
    input  logic [PageWidth:0]   pages_i,
    input  logic [NumDies-1:0]   dies_i,
    input  dram_addr_t           scratch_base_i,
    input  logic [AreaCount-1:0] footer_found_i,
    input  logic                 footer_final_i,
    input  logic                 footer_busy_i,
    output logic [AreaWidth-1:0] image_o,
    output logic                 busy_o,
    output logic                 done_o,

    // Picks of the footer step, and images ready for the stream readers
    input  logic                  job_valid_i,
    output logic                  job_pop_o,
    input  image_job_t            job_i,
    output logic [NumStreams-1:0] built_o,

    // Link RAM, for the header and the forward link; the footer reads go first
    input  logic     link_gnt_i,
    output logic     link_rd_valid_o,
    output sb_id_t   link_rd_sb_o,
    input  sb_link_t link_rd_data_i,

    // Die walker: one superblock at a time
    output logic                              walk_start_o,
    output sb_id_t                            walk_sb_o,
    output logic [NumDies-1:0]                walk_dies_o,
    output logic [NumDies-1:0][NumPlanes-1:0] walk_planes_o,
    input  logic                              walk_finished_i,
    output logic                              verdict_stop_o,

    // Beats of the walker's reads, registered once by the caller
    input  logic                 beat_valid_i,
    input  sysop_beat_t          beat_i,
    input  logic [PageWidth-1:0] beat_page_i,
    output logic                 beat_ready_o,

    // DRAM client port
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    output logic      dram_w_valid_o,
    input  logic      dram_w_ready_i,
    output axi_w_t    dram_w_o,
    input  logic      dram_b_valid_i
);

  `include "hsw_assert.svh"

  localparam int unsigned SlotWidth = SbOffsetWidth;
  localparam int unsigned ZeroBurst = 16;
  localparam int unsigned EntryDepth = 32;
  // Beats already granted when ready falls: scheduler output, caller's register, our own stage
  localparam int unsigned EntrySkid = 6;
  localparam int unsigned OutstandingWidth = 8;
  localparam int unsigned OutstandingMax = 120;

  typedef enum logic [3:0] {
    ImIdle,
    ImPick,
    ImQuery,
    ImHeadReq,
    ImHead,
    ImPrefix,
    ImSize,
    ImZero,
    ImWalk,
    ImDone
  } image_e;

  typedef struct packed {
    dram_addr_t addr;
    logic       clear;
    logic       upper;
    logic [127:0] entry;
  } entry_t;

  image_e state_q;
  logic [1:0] stream_q;
  sb_id_t cur_q;
  logic [AreaWidth-1:0] image_q;
  dram_addr_t area_q;
  logic [NumDies-1:0][NumPlanes-1:0] good_q;
  logic [NumDies-1:0][NumPlanes-1:0] live_q;
  sb_header_t header_q;
  stream_e header_stream_q;
  logic [DieWidth-1:0] prefix_die_q;
  logic [SlotWidth:0] run_q;
  logic [NumDies-1:0][SlotWidth:0] offset_q;
  logic [SlotWidth:0] row_units_q;
  logic [SlotWidth:0] zero_words_q;
  logic [SlotWidth:0] zero_sent_q;
  logic [OutstandingWidth-1:0] outstanding_q;

  function automatic logic [2:0] count_planes(logic [NumPlanes-1:0] planes);
    logic [2:0] count;
    count = '0;
    for (int p = 0; p < NumPlanes; p++) count = count + 3'(planes[p]);
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Entries from unit beats: E1 forms the entry and the row base, E2 adds the die and plane offset

  // A plane retired in an earlier life still holds that life's pages, so page 0 has to show this life's header. Unit
  // u carries header bits [24u+23:24u], so a stale plane can pass the first units before one of them differs. Their
  // entries are then cleared again with one two-beat write over the plane's four slots.
  logic header_wrong;
  logic [1:0] unit_in_plane;

  assign unit_in_plane = beat_i.unit[1:0];
  assign header_wrong  = (beat_page_i == '0) &&
                         ((beat_i.spare.aux != header_q[24*unit_in_plane+:24]) ||
                          (beat_i.spare.stream != header_stream_q));

  logic unit_beat;
  logic unit_dead;
  logic unit_slot;
  logic [DieWidth-1:0] beat_die;
  logic [1:0] beat_plane;
  logic [NumChannels-1:0][NumPlanes-1:0] dead_q;
  logic [NumPlanes-1:0] dead_now;
  logic [ChannelWidth-1:0] beat_channel;

  assign beat_die     = beat_i.die;
  assign beat_channel = beat_i.die[ChannelWidth-1:0];
  assign beat_plane   = beat_i.unit[3:2];
  assign unit_beat    = (state_q == ImWalk) && beat_valid_i && !beat_i.header;
  assign unit_dead    = (beat_i.result == FopErased) || (beat_i.spare.stype == SpareTorn) || header_wrong;
  assign unit_slot    = unit_beat && !unit_dead && !dead_q[beat_channel][beat_plane];

  logic unit_clear;

  assign unit_clear = unit_beat && header_wrong && (unit_in_plane != 2'd0) && !dead_q[beat_channel][beat_plane];

  // Planes that met their end in this op, per channel since one channel's beats arrive together
  always_comb begin
    dead_now = dead_q[beat_channel];
    if (unit_beat && unit_dead) dead_now[beat_plane] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
    end else if ((state_q == ImWalk) && beat_valid_i) begin
      dead_q[beat_channel] <= beat_i.last ? '0 : dead_now;
    end
  end

  assign verdict_stop_o = (live_q[beat_die] & ~dead_now) == '0;

  // Rank of the plane among the good planes of its die
  logic [NumPlanes-1:0] die_good;
  logic [2:0] plane_rank;

  assign die_good   = good_q[beat_die];
  assign plane_rank = count_planes(die_good & ((NumPlanes'(1) << beat_plane) - 1'b1));

  logic e1_valid_q;
  logic e1_clear_q;
  logic [SlotWidth:0] e1_row_q;
  logic [SlotWidth:0] e1_offset_q;
  logic [127:0] e1_entry_q;
  logic [31:0] entry_flags;

  always_comb begin
    entry_flags        = '0;
    entry_flags[0]     = (beat_i.spare.stype == SpareData) || (beat_i.spare.stype == SpareJournal) ||
                         (beat_i.spare.stype == SpareCheckpoint);
    entry_flags[2]     = beat_i.spare.stype == SparePad;
    entry_flags[10:8]  = beat_i.spare.stype;
    entry_flags[14:12] = beat_i.spare.flags;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q  <= 1'b0;
      e1_clear_q  <= 1'b0;
      e1_row_q    <= '0;
      e1_offset_q <= '0;
      e1_entry_q  <= '0;
    end else begin
      e1_valid_q <= unit_slot || unit_clear;
      e1_clear_q <= unit_clear;
      if (unit_slot) begin
        e1_row_q    <= (SlotWidth + 1)'(beat_page_i * row_units_q);
        e1_offset_q <= offset_q[beat_die] + (SlotWidth + 1)'({plane_rank, 2'b00}) +
                       (SlotWidth + 1)'(beat_i.unit[1:0]);
        e1_entry_q  <= {beat_i.spare.seq, entry_flags, beat_i.spare.lba};
      end else if (unit_clear) begin
        e1_row_q    <= '0;
        e1_offset_q <= offset_q[beat_die] + (SlotWidth + 1)'({plane_rank, 2'b00});
        e1_entry_q  <= '0;
      end
    end
  end

  logic [SlotWidth:0] e2_slot;
  entry_t e2_entry;

  assign e2_slot        = e1_row_q + e1_offset_q;
  assign e2_entry.addr  = area_q + (dram_addr_t'(e2_slot[SlotWidth:1]) << 5);
  assign e2_entry.clear = e1_clear_q;
  assign e2_entry.upper = e2_slot[0];
  assign e2_entry.entry = e1_entry_q;

  // ---------------------------------------------------------------------------
  // Entry writes: one single-beat burst per entry, with the strobes of its half

  logic entry_valid;
  logic entry_pop;
  entry_t entry_head;
  logic [$clog2(EntryDepth):0] entry_count;
  logic entry_push_ready;

  hsw_fifo #(
      .Width($bits(entry_t)),
      .Depth(EntryDepth)
  ) u_entry_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(e1_valid_q),
      .push_ready_o(entry_push_ready),
      .push_data_i (e2_entry),
      .pop_valid_o (entry_valid),
      .pop_ready_i (entry_pop),
      .pop_data_o  (entry_head),
      .count_o     (entry_count)
  );

  assign beat_ready_o = 32'(entry_count) + EntrySkid <= EntryDepth;

  // W beats wait for their request in a small queue: entries carry their data, zero bursts their length
  typedef struct packed {
    logic         zero;
    logic         clear;
    logic         upper;
    logic [127:0] entry;
  } wdata_t;

  logic req_valid;
  dram_req_t req;
  logic req_fire;
  logic zero_issue;
  logic w_push_ready;
  logic w_valid;
  logic w_pop;
  wdata_t w_head;
  logic [3:0] w_beat_q;
  wdata_t w_push;

  assign w_push.zero  = !entry_pop;
  assign w_push.clear = entry_head.clear;
  assign w_push.upper = entry_head.upper;
  assign w_push.entry = entry_head.entry;

  assign zero_issue = (state_q == ImZero) && (zero_sent_q < zero_words_q) &&
                      (outstanding_q < OutstandingWidth'(OutstandingMax));
  assign entry_pop  = entry_valid && !zero_issue && w_push_ready && dram_req_ready_i &&
                      (outstanding_q < OutstandingWidth'(OutstandingMax));

  always_comb begin
    req_valid = 1'b0;
    req       = '0;
    if (zero_issue && w_push_ready) begin
      req_valid = 1'b1;
      req.write = 1'b1;
      req.addr  = area_q + (dram_addr_t'(zero_sent_q) << 5);
      req.len   = 8'(ZeroBurst - 1);
    end else if (entry_valid && w_push_ready && (outstanding_q < OutstandingWidth'(OutstandingMax))) begin
      req_valid = 1'b1;
      req.write = 1'b1;
      req.addr  = entry_head.addr;
      req.len   = entry_head.clear ? 8'd1 : 8'd0;
    end
  end

  assign dram_req_valid_o = req_valid;
  assign dram_req_o       = req;
  assign req_fire         = req_valid && dram_req_ready_i;

  hsw_fifo #(
      .Width($bits(wdata_t)),
      .Depth(4)
  ) u_w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(req_fire && req.write),
      .push_ready_o(w_push_ready),
      .push_data_i (w_push),
      .pop_valid_o (w_valid),
      .pop_ready_i (w_pop),
      .pop_data_o  (w_head),
      .count_o     ()
  );

  always_comb begin
    dram_w_o      = '0;
    dram_w_valid_o = w_valid;
    if (w_head.zero) begin
      dram_w_o.strb = '1;
      dram_w_o.last = w_beat_q == 4'(ZeroBurst - 1);
    end else if (w_head.clear) begin
      dram_w_o.strb = '1;
      dram_w_o.last = w_beat_q == 4'd1;
    end else begin
      dram_w_o.data = {w_head.entry, w_head.entry};
      dram_w_o.strb = w_head.upper ? {16'hFFFF, 16'h0000} : {16'h0000, 16'hFFFF};
      dram_w_o.last = 1'b1;
    end
  end

  assign w_pop = w_valid && dram_w_ready_i && dram_w_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q      <= '0;
      outstanding_q <= '0;
    end else begin
      if (dram_w_valid_o && dram_w_ready_i) w_beat_q <= dram_w_o.last ? '0 : w_beat_q + 1'b1;
      outstanding_q <= outstanding_q + OutstandingWidth'(req_fire && req.write) -
                       OutstandingWidth'(dram_b_valid_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Superblock sequencer

  logic quiet;
  logic walked_q;

  assign quiet = !e1_valid_q && !entry_valid && !w_valid && (outstanding_q == '0) && !beat_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ImIdle;
      stream_q     <= '0;
      cur_q        <= '0;
      image_q      <= '0;
      area_q       <= '0;
      good_q       <= '0;
      live_q       <= '0;
      prefix_die_q <= '0;
      run_q        <= '0;
      offset_q     <= '0;
      row_units_q  <= '0;
      zero_words_q <= '0;
      zero_sent_q  <= '0;
      header_q     <= '0;
      header_stream_q <= StreamHost;
      walked_q     <= 1'b0;
    end else begin
      // The walker's end is a pulse, and its last entries may still be on their way to DRAM
      if (walk_start_o) walked_q <= 1'b0;
      else if ((state_q == ImWalk) && walk_finished_i) walked_q <= 1'b1;

      if (zero_issue && req_fire) zero_sent_q <= zero_sent_q + (SlotWidth + 1)'(ZeroBurst);
      if ((state_q == ImWalk) && beat_valid_i && beat_i.last) live_q[beat_die] <= live_q[beat_die] & ~dead_now;

      unique case (state_q)
        ImIdle: begin
          if (start_i) state_q <= ImPick;
        end

        // Next pick of the footer step; we are done once it has picked its last
        ImPick: begin
          if (job_valid_i) begin
            cur_q    <= job_i.sb;
            image_q  <= job_i.area;
            stream_q <= job_i.stream;
            state_q  <= ImQuery;
          end else if (!footer_busy_i) begin
            state_q <= ImDone;
          end
        end

        // The footer verdict is registered, so it follows the new area a cycle late
        ImQuery: state_q <= ImHeadReq;

        // A superblock whose footer was read whole already has its image. The footer reads run beside us, so we
        // wait for the verdict of this one.
        ImHeadReq: begin
          if (footer_final_i && footer_found_i[image_q]) begin
            state_q <= ImPick;
          end else if (footer_final_i && link_gnt_i) begin
            area_q  <= scratch_base_i + ((dram_addr_t'(image_q) + 1'b1) << AreaShift);
            state_q <= ImHead;
          end
        end

        // Header of the superblock, and every plane of the dies in use
        ImHead: begin
          header_q        <= sb_header_t'({4'b0, link_rd_data_i.erase_count, link_rd_data_i.prev_sb,
                                           link_rd_data_i.open_seq});
          header_stream_q <= link_rd_data_i.stream;
          for (int d = 0; d < NumDies; d++) good_q[d] <= {NumPlanes{dies_i[d]}};
          prefix_die_q <= '0;
          run_q        <= '0;
          state_q      <= ImPrefix;
        end

        // First slot of each die in a page row
        ImPrefix: begin
          offset_q[prefix_die_q] <= run_q;
          run_q <= run_q + (SlotWidth + 1)'({count_planes(good_q[prefix_die_q]), 2'b00});
          prefix_die_q <= prefix_die_q + 1'b1;
          if (prefix_die_q == DieWidth'(NumDies - 1)) state_q <= ImSize;
        end

        ImSize: begin
          row_units_q  <= run_q;
          zero_words_q <= (SlotWidth + 1)'(pages_i * run_q) >> 1;
          zero_sent_q  <= '0;
          live_q       <= good_q;
          state_q      <= ImZero;
        end

        ImZero: begin
          if ((zero_sent_q >= zero_words_q) && quiet) state_q <= (good_q == '0) ? ImPick : ImWalk;
        end

        ImWalk: begin
          if (walked_q && quiet) state_q <= ImPick;
        end

        ImDone: state_q <= ImIdle;

        default: state_q <= ImIdle;
      endcase
    end
  end

  assign walk_start_o    = (state_q == ImZero) && (zero_sent_q >= zero_words_q) && quiet && (good_q != '0);
  assign walk_sb_o       = cur_q;
  assign walk_planes_o   = live_q;
  assign link_rd_valid_o = (state_q == ImHeadReq) && footer_final_i && !footer_found_i[image_q];
  assign image_o         = image_q;
  assign link_rd_sb_o    = cur_q;
  assign busy_o          = state_q != ImIdle;
  assign done_o          = state_q == ImDone;
  assign job_pop_o       = (state_q == ImPick) && job_valid_i;

  // An image is ready once its footer read whole, or once its scan has written its last entry
  logic built;

  assign built = ((state_q == ImHeadReq) && footer_final_i && footer_found_i[image_q]) ||
                 ((state_q == ImZero) && (zero_sent_q >= zero_words_q) && quiet && (good_q == '0)) ||
                 ((state_q == ImWalk) && walked_q && quiet);

  always_comb begin
    built_o = '0;
    built_o[stream_q] = built;
  end

  always_comb begin
    for (int d = 0; d < NumDies; d++) walk_dies_o[d] = good_q[d] != '0;
  end

  logic unused_image;
  assign unused_image = ^{link_rd_data_i, beat_i.tag, beat_i.plane_result, entry_push_ready, header_q.zero};

  `HSW_ASSERT(EntryRoom, e1_valid_q |-> entry_push_ready)
  `HSW_ASSERT(ClearOnFirstSlot, e1_valid_q && e1_clear_q |-> e2_slot[1:0] == '0)
  `HSW_ASSERT(ZeroBurstsWhole, (state_q == ImZero) |-> zero_sent_q[3:0] == '0)
  `HSW_ASSERT_KNOWN(ReqValidKnown, dram_req_valid_o)

endmodule
