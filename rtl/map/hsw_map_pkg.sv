// Map cache and map update types
package hsw_map_pkg;

  import hsw_pkg::*;

  // Line and set geometry
  localparam int unsigned MapEntryIdxWidth = $clog2(MapLineEntries);
  localparam int unsigned MapSetWidth = $clog2(MapCacheSets);
  localparam int unsigned MapWayWidth = $clog2(MapCacheWays);
  localparam int unsigned MapLineAddrWidth = LbaWidth - MapEntryIdxWidth;
  localparam int unsigned MapTagWidth = MapLineAddrWidth - MapSetWidth;
  localparam int unsigned MapLineBits = MapLineEntries * PpaWidth;
  localparam int unsigned MapAgeWidth = MapWayWidth;

  // Miss handling resources
  localparam int unsigned MapMshrIdWidth = $clog2(MapMshrs);
  localparam int unsigned MapWaiters = 64;
  localparam int unsigned MapWaiterIdWidth = $clog2(MapWaiters);
  localparam int unsigned MapFills = 32;
  localparam int unsigned MapFillIdWidth = $clog2(MapFills);
  localparam int unsigned MapWritebacks = 8;
  localparam int unsigned MapWbIdWidth = $clog2(MapWritebacks);
  localparam int unsigned MapWbTrackers = 32;
  localparam int unsigned MapWbTrackIdWidth = $clog2(MapWbTrackers);
  localparam int unsigned MapBeatBits = AxiDataWidth;

  // Ops in flight between acceptance and the lookup stage, plus the one being accepted
  localparam int unsigned MapFrontDepth = 4;

  localparam int unsigned MapHitLatencyMax = 12;
  localparam int unsigned MapStampWidth = 8;

  localparam int unsigned TrimWinIdxWidth = $clog2(TrimWindows);

  // A waiting clean takes the pipeline entry over host ops after this many cycles
  localparam int unsigned MapCleanShareWait = 15;

  typedef logic [MapSetWidth-1:0] map_set_t;
  typedef logic [MapWayWidth-1:0] map_way_t;
  typedef logic [MapTagWidth-1:0] map_tag_t;
  typedef logic [MapLineAddrWidth-1:0] map_line_addr_t;
  typedef logic [MapLineEntries-1:0][PpaWidth-1:0] map_line_t;
  typedef logic [MapMshrIdWidth-1:0] map_mshr_id_t;
  typedef logic [MapWaiterIdWidth-1:0] map_waiter_id_t;
  typedef logic [MapFillIdWidth-1:0] map_fill_id_t;
  typedef logic [MapWbIdWidth-1:0] map_wb_id_t;
  typedef logic [MapWbTrackIdWidth-1:0] map_wb_track_t;
  typedef logic [MapStampWidth-1:0] map_stamp_t;

  typedef enum logic [1:0] {
    MapSrcHost = 2'd0,
    MapSrcGc   = 2'd1,
    MapSrcTrim = 2'd2,
    MapSrcSet  = 2'd3
  } map_src_e;

  // Op as it travels through the cache, and as it waits on a miss
  typedef struct packed {
    map_op_e                    op;
    lba_t                       lba;
    ppa_t                       expect_ppa;
    stream_e                    stream;
    handle_t                    handle;
    logic                       fua;
    logic [MapReqIdWidth-1:0]   id;
    map_src_e                   src;
    logic [TrimWinIdxWidth-1:0] window;
    logic                       trim_hit;
    map_way_t                   way;
  } map_cache_op_t;

  // Pipeline slot kinds: an issued op, a waiter replayed after its fill, a line install, or a clean of one line
  typedef enum logic [1:0] {
    SlotIssue   = 2'd0,
    SlotReplay  = 2'd1,
    SlotInstall = 2'd2,
    SlotClean   = 2'd3
  } map_slot_e;

  // Each helper takes one field of the LBA and ignores the rest
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic map_set_t lba_set(lba_t lba);
    return lba[MapEntryIdxWidth+:MapSetWidth];
  endfunction

  function automatic map_tag_t lba_tag(lba_t lba);
    return lba[LbaWidth-1-:MapTagWidth];
  endfunction

  function automatic map_line_addr_t lba_line(lba_t lba);
    return lba[LbaWidth-1-:MapLineAddrWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
