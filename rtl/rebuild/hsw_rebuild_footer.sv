// Footer reads of the replayed superblocks
//
// We pick the replayed superblocks oldest first in each stream, taking the streams in turn, each into the next
// area of its stream's ring while the ring has one free, and hand each pick to the scan. The footer die-pages are
// found from the loaded bad-block row: they are the shortest run of trailing die-pages that holds ceil(T/256) units.
// Each footer die-page is read with one data read straight into the image area, so a closed superblock needs no
// scan. Reads of different superblocks overlap, one per die. A superblock counts as read only if every footer unit
// comes back OK with a FOOTER spare of the right index and the slot count of the loaded row in its aux; any other
// goes to the scan.
module hsw_rebuild_footer
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                            start_i,
    input  logic [PageWidth:0]              pages_i,
    input  logic [NumDies-1:0]              dies_i,
    input  dram_addr_t                      scratch_base_i,
    input  dram_addr_t                      bbt_base_i,
    input  logic [NumStreams-1:0]           chain_valid_i,
    input  sb_id_t [NumStreams-1:0]         chain_tail_i,
    output logic                            busy_o,
    output logic [AreaCount-1:0]            found_o,

    // Picks for the scan, and areas the stream readers have finished with
    output logic                            job_valid_o,
    input  logic                            job_ready_i,
    output image_job_t                      job_o,
    input  logic [NumStreams-1:0]           freed_i,

    // Verdict of one area: final once every footer read of it has returned
    input  logic [AreaWidth-1:0]            query_area_i,
    output logic                            final_o,

    // Link RAM, for the forward links
    output logic     link_rd_valid_o,
    output sb_id_t   link_rd_sb_o,
    input  sb_link_t link_rd_data_i,

    // Footer reads and their beats, registered once by the caller
    output logic        sysop_valid_o,
    input  logic        sysop_ready_i,
    output sysop_req_t  sysop_o,
    input  logic        beat_valid_i,
    input  sysop_beat_t beat_i,

    // DRAM reads of bad-block rows
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i
);

  `include "hsw_assert.svh"

  localparam int unsigned UnitShift = 12;
  localparam int unsigned UnitCountWidth = SbOffsetWidth + 1;
  localparam int unsigned EntryShift = 8;

  typedef logic [UnitCountWidth-1:0] count_t;

  typedef enum logic [3:0] {
    FtIdle,
    FtPick,
    FtBbtReq,
    FtBbtData,
    FtCount,
    FtSize,
    FtFoot,
    FtBack,
    FtIssue,
    FtLink,
    FtLinkData,
    FtFinish,
    FtDone
  } footer_e;

  function automatic logic [2:0] count_planes(logic [NumPlanes-1:0] planes);
    logic [2:0] count;
    count = '0;
    for (int p = 0; p < NumPlanes; p++) count = count + 3'(planes[p]);
    return count;
  endfunction

  function automatic logic [DiePageUnits-1:0] units_of(logic [NumPlanes-1:0] planes);
    logic [DiePageUnits-1:0] units;
    for (int p = 0; p < NumPlanes; p++) units[p*UnitsPerPage+:UnitsPerPage] = {UnitsPerPage{planes[p]}};
    return units;
  endfunction

  // The lowest count set bits of a unit mask
  function automatic logic [DiePageUnits-1:0] lowest_units(logic [DiePageUnits-1:0] units, count_t count);
    logic [DiePageUnits-1:0] kept;
    count_t taken;
    kept  = '0;
    taken = '0;
    for (int u = 0; u < DiePageUnits; u++) begin
      if (units[u] && (taken < count)) begin
        kept[u] = 1'b1;
        taken   = taken + 1'b1;
      end
    end
    return kept;
  endfunction

  footer_e state_q;
  logic [1:0] stream_q;
  sb_id_t cur_q;
  logic [AreaWidth-1:0] image_q;
  dram_addr_t area_q;
  sb_id_t [NumStreams-1:0] cursor_q;
  logic [NumStreams-1:0] cursor_valid_q;
  logic [NumStreams-1:0][RingWidth-1:0] ring_q;
  logic [NumStreams-1:0][RingWidth:0] in_use_q;
  logic pick;
  logic [AreaWidth-1:0] pick_area;
  logic [NumDies-1:0][NumPlanes-1:0] good_q;
  logic [DieWidth-1:0] count_die_q;
  count_t row_units_q;
  count_t total_q;
  count_t foot_q;
  count_t acc_q;
  count_t first_q;
  count_t slots_q;
  logic [PageWidth-1:0] page_q;
  logic [DieWidth-1:0] die_q;
  logic bbt_req_q;
  logic [AreaCount-1:0] issued_q;
  logic [AreaCount-1:0] passed_q;
  logic [AreaCount-1:0] bad_q;

  // ---------------------------------------------------------------------------
  // Per die: the one footer read of this unit in flight, and where its units belong

  logic [NumDies-1:0] die_busy_q;
  logic [NumDies-1:0][AreaWidth-1:0] op_image_q;
  count_t [NumDies-1:0] op_first_q;
  count_t [NumDies-1:0] op_slots_q;
  logic [NumDies-1:0][UnitIndexWidth:0] op_units_q;
  logic [NumDies-1:0][UnitIndexWidth:0] op_seen_q;

  logic [2:0] die_planes;
  count_t die_units;
  count_t left;
  count_t take_units;
  logic [DiePageUnits-1:0] take_mask;
  logic issue;
  logic req_valid_q;
  sysop_req_t req_q;

  assign die_planes = count_planes(good_q[die_q]);
  assign die_units  = count_t'({die_planes, 2'b00});
  assign left       = foot_q - first_q;
  assign take_units = (die_units < left) ? die_units : left;
  assign take_mask  = lowest_units(units_of(good_q[die_q]), take_units);
  assign issue      = (state_q == FtIssue) && (die_units != '0) && !die_busy_q[die_q] &&
                      (!req_valid_q || sysop_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (issue) begin
      req_valid_q         <= 1'b1;
      req_q               <= '0;
      req_q.opcode        <= FopRead;
      req_q.die           <= die_q;
      req_q.block         <= cur_q;
      req_q.page          <= page_q;
      req_q.unit_mask     <= take_mask;
      req_q.dram_base     <= area_q + (dram_addr_t'(first_q) << UnitShift);
      req_q.tag           <= TagFooter;
    end else if (sysop_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign sysop_valid_o = req_valid_q;
  assign sysop_o       = req_q;

  // Unit k of a footer read must be footer unit first + k
  logic [DieWidth-1:0] beat_die;
  logic unit_good;
  count_t unit_index;

  assign beat_die   = beat_i.die;
  assign unit_index = op_first_q[beat_die] + count_t'(op_seen_q[beat_die]);
  assign unit_good  = (beat_i.result == FopOk) && (beat_i.spare.stype == SpareFooter) &&
                      (beat_i.spare.lba == 32'(unit_index)) &&
                      (beat_i.spare.aux == SpareAuxWidth'(op_slots_q[beat_die]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      die_busy_q <= '0;
      op_image_q <= '0;
      op_first_q <= '0;
      op_slots_q <= '0;
      op_units_q <= '0;
      op_seen_q  <= '0;
      bad_q      <= '0;
    end else begin
      if (start_i) bad_q <= '0;
      if (pick) bad_q[pick_area] <= 1'b0;
      if (issue) begin
        die_busy_q[die_q] <= 1'b1;
        op_image_q[die_q] <= image_q;
        op_first_q[die_q] <= first_q;
        op_slots_q[die_q] <= slots_q;
        op_units_q[die_q] <= (UnitIndexWidth + 1)'(take_units);
        op_seen_q[die_q]  <= '0;
      end
      if (beat_valid_i && !beat_i.header) begin
        op_seen_q[beat_die] <= op_seen_q[beat_die] + 1'b1;
        if (!unit_good) bad_q[op_image_q[beat_die]] <= 1'b1;
      end
      if (beat_valid_i && beat_i.last) begin
        die_busy_q[beat_die] <= 1'b0;
        if (op_seen_q[beat_die] + (UnitIndexWidth + 1)'(!beat_i.header) != op_units_q[beat_die]) begin
          bad_q[op_image_q[beat_die]] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Picks: the streams in turn, each while its ring has a free area

  logic step_back_wrap;
  logic step_on_wrap;
  logic ring_free;

  assign step_back_wrap = die_q == '0;
  assign step_on_wrap   = die_q == DieWidth'(NumDies - 1);
  assign ring_free      = in_use_q[stream_q] < (RingWidth + 1)'(AreasPerStream);
  assign pick           = (state_q == FtPick) && cursor_valid_q[stream_q] && ring_free && job_ready_i;
  assign pick_area      = {stream_q, ring_q[stream_q]};

  assign job_valid_o = pick;
  assign job_o.stream = stream_q;
  assign job_o.sb     = cursor_q[stream_q];
  assign job_o.area   = pick_area;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        if (start_i) begin
          in_use_q[s] <= '0;
        end else begin
          in_use_q[s] <= in_use_q[s] + (RingWidth + 1)'(pick && (stream_q == 2'(s))) -
                         (RingWidth + 1)'(freed_i[s]);
        end
      end
    end
  end

  logic [NumStreams-1:0] ring_busy;

  always_comb begin
    for (int s = 0; s < NumStreams; s++) ring_busy[s] = in_use_q[s] != '0;
  end

  // ---------------------------------------------------------------------------
  // Superblock sequencer

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FtIdle;
      stream_q    <= '0;
      cur_q       <= '0;
      image_q     <= '0;
      area_q      <= '0;
      cursor_q    <= '0;
      cursor_valid_q <= '0;
      ring_q      <= '0;
      good_q      <= '0;
      count_die_q <= '0;
      row_units_q <= '0;
      total_q     <= '0;
      foot_q      <= '0;
      acc_q       <= '0;
      first_q     <= '0;
      slots_q     <= '0;
      page_q      <= '0;
      die_q       <= '0;
      bbt_req_q   <= 1'b0;
      issued_q    <= '0;
      passed_q    <= '0;
    end else begin
      if (bbt_req_q && dram_req_ready_i) bbt_req_q <= 1'b0;

      unique case (state_q)
        FtIdle: begin
          if (start_i) begin
            state_q        <= FtPick;
            stream_q       <= '0;
            cursor_q       <= chain_tail_i;
            cursor_valid_q <= chain_valid_i;
            ring_q         <= '0;
            issued_q       <= '0;
            passed_q       <= '0;
          end
        end

        // A stream whose ring is full waits for its reader, and the others go ahead meanwhile
        FtPick: begin
          if (cursor_valid_q == '0) begin
            state_q <= FtFinish;
          end else if (pick) begin
            cur_q              <= cursor_q[stream_q];
            image_q            <= pick_area;
            ring_q[stream_q]   <= ring_q[stream_q] + 1'b1;
            issued_q[pick_area] <= 1'b0;
            passed_q[pick_area] <= 1'b0;
            state_q            <= FtBbtReq;
          end else begin
            stream_q <= stream_q + 1'b1;
          end
        end

        FtBbtReq: begin
          bbt_req_q <= 1'b1;
          area_q    <= scratch_base_i + ((dram_addr_t'(image_q) + 1'b1) << AreaShift);
          state_q   <= FtBbtData;
        end

        FtBbtData: begin
          if (dram_r_valid_i) begin
            for (int d = 0; d < NumDies; d++) begin
              good_q[d] <= dies_i[d] ? ~dram_r_i.data[d*NumPlanes+:NumPlanes] : '0;
            end
            count_die_q <= '0;
            row_units_q <= '0;
            state_q     <= FtCount;
          end
        end

        // Good units in a page row, one die per cycle
        FtCount: begin
          count_die_q <= count_die_q + 1'b1;
          row_units_q <= row_units_q + count_t'({count_planes(good_q[count_die_q]), 2'b00});
          if (count_die_q == DieWidth'(NumDies - 1)) state_q <= FtSize;
        end

        FtSize: begin
          total_q <= count_t'(pages_i * row_units_q);
          state_q <= FtFoot;
        end

        // A superblock with no good unit has no footer
        FtFoot: begin
          foot_q  <= (total_q + count_t'((1 << EntryShift) - 1)) >> EntryShift;
          acc_q   <= '0;
          page_q  <= PageWidth'(pages_i - 1'b1);
          die_q   <= DieWidth'(NumDies - 1);
          state_q <= (total_q == '0) ? FtLink : FtBack;
        end

        // Back over the die-pages from the last one until they hold the footer
        FtBack: begin
          acc_q <= acc_q + die_units;
          if ((die_units != '0) && (acc_q + die_units >= foot_q)) begin
            first_q <= '0;
            slots_q <= total_q - (acc_q + die_units);
            state_q <= FtIssue;
          end else begin
            die_q <= die_q - 1'b1;
            if (step_back_wrap) page_q <= page_q - 1'b1;
          end
        end

        // Forward over the footer die-pages, one read each
        FtIssue: begin
          if (die_units == '0) begin
            die_q <= die_q + 1'b1;
            if (step_on_wrap) page_q <= page_q + 1'b1;
          end else if (issue) begin
            first_q <= first_q + take_units;
            if (take_units >= left) begin
              issued_q[image_q] <= 1'b1;
              state_q           <= FtLink;
            end else begin
              die_q <= die_q + 1'b1;
              if (step_on_wrap) page_q <= page_q + 1'b1;
            end
          end
        end

        FtLink: state_q <= FtLinkData;

        // The stream's next superblock, and the next stream's turn
        FtLinkData: begin
          passed_q[image_q]        <= 1'b1;
          cursor_q[stream_q]       <= link_rd_data_i.next_sb;
          cursor_valid_q[stream_q] <= link_rd_data_i.next_sb != SbNone;
          stream_q                 <= stream_q + 1'b1;
          state_q                  <= FtPick;
        end

        FtFinish: begin
          if (!req_valid_q && (die_busy_q == '0)) state_q <= FtDone;
        end

        FtDone: state_q <= FtIdle;

        default: state_q <= FtIdle;
      endcase
    end
  end

  always_comb begin
    dram_req_o      = '0;
    dram_req_o.addr = bbt_base_i + (dram_addr_t'(cur_q) << SbtWordShift);
    dram_req_o.id   = FooterDramId;
  end

  assign dram_req_valid_o = bbt_req_q;
  assign link_rd_valid_o  = state_q == FtLink;
  assign link_rd_sb_o     = cur_q;
  assign busy_o           = state_q != FtIdle;
  assign found_o          = issued_q & ~bad_q;

  // Registered, since the scan asks again only two cycles after its image changed
  logic query_in_flight;
  logic final_q;

  always_comb begin
    query_in_flight = 1'b0;
    for (int d = 0; d < NumDies; d++) begin
      if (die_busy_q[d] && (op_image_q[d] == query_area_i)) query_in_flight = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= 1'b0;
    end else begin
      final_q <= passed_q[query_area_i] && !query_in_flight && !start_i;
    end
  end

  assign final_o = final_q;

  logic unused_footer;
  assign unused_footer = ^{dram_r_i.id, dram_r_i.resp, dram_r_i.last, link_rd_data_i, beat_i.tag, beat_i.unit,
                           beat_i.plane_result, beat_i.spare.stream, beat_i.spare.flags,
                           beat_i.spare.seq};

  `HSW_ASSERT_HANDSHAKE(SysopHandshake, sysop_valid_o, sysop_ready_i, sysop_o)
  `HSW_ASSERT(BeatsOfBusyDie, beat_valid_i |-> die_busy_q[beat_die])
  `HSW_ASSERT(IssueToIdleDie, issue |-> !die_busy_q[die_q])
  `HSW_ASSERT(FooterWithinSuperblock, (state_q == FtBack) |-> acc_q < foot_q)
  `HSW_ASSERT(RingWithinAreas, in_use_q[stream_q] <= (RingWidth + 1)'(AreasPerStream))
  `HSW_ASSERT(FreeOnlyInUse, (freed_i & ~ring_busy) == '0)
  `HSW_ASSERT_KNOWN(SysopValidKnown, sysop_valid_o)

endmodule
