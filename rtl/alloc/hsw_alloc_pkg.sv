// Types and helpers of the write-point allocator
package hsw_alloc_pkg;

  import hsw_pkg::*;

  // Streams with a write point of their own; the last one is the system stream
  localparam int unsigned DataStreams = 3;
  localparam int unsigned WriteStreams = NumStreams;

  // Superblocks a write point holds from grant to close: open, pre-opened and two waiting for their footers
  localparam int unsigned SbContexts = 4;
  localparam int unsigned CtxWidth = $clog2(SbContexts);

  // Footer staging: one area per stream and context, each sized for the largest superblock
  localparam int unsigned FooterEntryShift = 4;
  localparam int unsigned FooterUnitShift = 12;
  localparam int unsigned FooterAreaShift = PageWidth + DieWidth + PlaneWidth + UnitWidth + FooterEntryShift;
  localparam int unsigned FooterUnitsWidth = SbOffsetWidth - 8 + 1;

  // Entry index inside one stream's part of the staging pool: {channel, die_in_channel, page[0]}
  localparam int unsigned LocalWidth = ChannelWidth + DieInChannelWidth + 1;
  localparam int unsigned LocalEntries = 1 << LocalWidth;
  localparam int unsigned RingPtrWidth = LocalWidth + 1;

  localparam int unsigned RankWidth = $clog2(DiePageUnits) + 1;
  localparam int unsigned UnitIdxWidth = $clog2(DiePageUnits);
  localparam int unsigned SbUnitsWidth = PageWidth + DieWidth + PlaneWidth + UnitWidth + 1;
  localparam int unsigned PayloadAddrWidth = StageIdWidth - ChannelWidth + UnitIdxWidth;
  localparam int unsigned HandleAddrWidth = StageIdWidth + UnitIdxWidth;

  typedef logic [LocalWidth-1:0] local_t;
  typedef logic [RingPtrWidth-1:0] ring_ptr_t;
  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [StageIdWidth-1:0] stage_id_t;
  typedef logic [SbUnitsWidth-1:0] sb_units_t;
  typedef logic [CtxWidth-1:0] ctx_t;
  typedef logic [FooterUnitsWidth-1:0] footer_units_t;

  // One published die-page of a write point
  typedef struct packed {
    sb_id_t               sb;
    logic [PageWidth-1:0] page;
    die_t                 die;
    logic [NumPlanes-1:0] planes;
  } slot_desc_t;

  // Staged unit payload, written at commit or at a system-unit bind. A data unit keeps its buffer handle in src, a
  // system unit its DRAM address, spare type and flags, and the issuer's client and tag.
  typedef struct packed {
    sys_client_e            client;
    logic [SysTagWidth-1:0] tag;
    dram_addr_t             src;
    spare_type_e            stype;
    logic [2:0]             flags;
    lba_t                   lba;
    seq_t                   seq;
  } stage_unit_t;

  // Re-placement buffer entries; a hit from there names the system stream and the entry in its stage id. A failed
  // die-page's units wait here until the whole die-page is captured, so the buffer holds one die-page and the margin.
  localparam int unsigned ReplaceDepth = 32;

  // Data unit of a failed plane, as the footer writer reads it back for re-placement
  typedef struct packed {
    logic [1:0] stream;
    stage_id_t  source;
    ppa_t       ppa;
    lba_t       lba;
    seq_t       seq;
    handle_t    handle;
  } lost_unit_t;

  // Footer entry flags
  localparam int unsigned FooterFlagData = 0;
  localparam int unsigned FooterFlagVoid = 1;
  localparam int unsigned FooterFlagPad = 2;

  function automatic logic [SpareAuxWidth-1:0] header_slice(sb_header_t header, logic [UnitWidth-1:0] unit);
    logic [HeaderWidth-1:0] bits;
    bits = header;
    return bits[unit*SpareAuxWidth+:SpareAuxWidth];
  endfunction

  function automatic logic [2:0] plane_count(logic [NumPlanes-1:0] planes);
    return 3'(planes[0]) + 3'(planes[1]) + 3'(planes[2]) + 3'(planes[3]);
  endfunction

  function automatic rank_t unit_total(logic [NumPlanes-1:0] planes);
    return {plane_count(planes), 2'b00};
  endfunction

  // Position of a unit among the good units of its die-page
  function automatic rank_t unit_rank(logic [NumPlanes-1:0] planes, logic [PlaneWidth-1:0] plane,
                                      logic [UnitWidth-1:0] unit);
    logic [NumPlanes-1:0] below;
    below = planes & ((NumPlanes'(1) << plane) - NumPlanes'(1));
    return {plane_count(below), unit};
  endfunction

  // Plane holding the k-th good plane of a die-page
  function automatic logic [PlaneWidth-1:0] nth_plane(logic [NumPlanes-1:0] planes,
                                                      logic [PlaneWidth-1:0] k);
    logic [PlaneWidth-1:0] result;
    logic [2:0] seen;
    result = '0;
    seen   = '0;
    for (int p = 0; p < NumPlanes; p++) begin
      if (planes[p]) begin
        if (seen == {1'b0, k}) result = PlaneWidth'(p);
        seen = seen + 3'd1;
      end
    end
    return result;
  endfunction

  // The lowest count good planes of a die-page
  function automatic logic [NumPlanes-1:0] first_planes(logic [NumPlanes-1:0] planes, logic [2:0] count);
    logic [NumPlanes-1:0] result;
    logic [2:0] taken;
    result = '0;
    taken  = '0;
    for (int p = 0; p < NumPlanes; p++) begin
      if (planes[p] && (taken < count)) begin
        result[p] = 1'b1;
        taken     = taken + 3'd1;
      end
    end
    return result;
  endfunction

  function automatic logic [DiePageUnits-1:0] unit_mask_of(logic [NumPlanes-1:0] planes);
    logic [DiePageUnits-1:0] mask;
    for (int p = 0; p < NumPlanes; p++)
    mask[p*UnitsPerPage+:UnitsPerPage] = {UnitsPerPage{planes[p]}};
    return mask;
  endfunction

  // The helpers below take whole ids and addresses and read only some of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] stream_of(stage_id_t id);
    return id[StageIdWidth-ChannelWidth-1-:2];
  endfunction

  function automatic stage_id_t stage_id_of(local_t index, logic [1:0] stream);
    return {index[LocalWidth-1-:ChannelWidth], stream, index[DieInChannelWidth:0]};
  endfunction

  function automatic local_t local_of(stage_id_t id);
    return {id[StageIdWidth-1-:ChannelWidth], id[DieInChannelWidth:0]};
  endfunction

  function automatic local_t local_of_ppa(ppa_fields_t f);
    return {f.die[ChannelWidth-1:0], f.die[DieWidth-1-:DieInChannelWidth], f.page[0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
