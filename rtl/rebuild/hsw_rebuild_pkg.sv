// Rebuild types and on-flash constants
package hsw_rebuild_pkg;
  import hsw_pkg::*;

  localparam int unsigned UnitIndexWidth = $clog2(DiePageUnits);
  localparam int unsigned ListMax = 48;
  localparam int unsigned ListSlots = 64;
  localparam int unsigned ListIndexWidth = $clog2(ListSlots);
  localparam int unsigned ListWordEntries = 16;

  // Footer image areas of rebuild scratch, a ring of four per stream, reused once the merge has read them
  localparam int unsigned AreasPerStream = 4;
  localparam int unsigned RingWidth = $clog2(AreasPerStream);
  localparam int unsigned AreaCount = NumStreams * AreasPerStream;
  localparam int unsigned AreaWidth = $clog2(AreaCount);
  localparam int unsigned AreaShift = 24;

  // DRAM IDs of the footer step's row reads, the bad-block fold and the walker's row reads, apart from the stream
  // readers' 1 to 5
  localparam logic [DramLocalIdWidth-1:0] FooterDramId = 5'd7;
  localparam logic [DramLocalIdWidth-1:0] RetireDramId = 5'd6;
  localparam logic [DramLocalIdWidth-1:0] RowDramId = 5'd8;

  // Tags 0 to 31 of the system-op port belong to rebuild
  localparam logic [SysOpTagWidth-1:0] TagSpare = 6'd0;
  localparam logic [SysOpTagWidth-1:0] TagData = 6'd1;
  localparam logic [SysOpTagWidth-1:0] TagDirect = 6'd2;
  localparam logic [SysOpTagWidth-1:0] TagJournal = 6'd3;
  localparam logic [SysOpTagWidth-1:0] TagFooter = 6'd4;
  localparam int unsigned TagOwnerBit = SysOpTagWidth - 1;

  localparam logic [31:0] AnchorMagic = 32'h4853_5741;
  localparam logic [31:0] RecordMagic = 32'h4853_5743;
  localparam int unsigned AnchorSuperblocks = 2;

  // Failure info
  localparam logic [3:0] InfoNoAnchor = 4'd1;
  localparam logic [3:0] InfoCheckpoint = 4'd2;
  localparam logic [3:0] InfoGeometry = 4'd3;

  // Scratch units under REBUILD_BASE
  localparam int unsigned ScratchAnchor = 0;
  localparam int unsigned ScratchRecord = 1;
  localparam int unsigned ScratchJournal = 2;
  // Part runs land in a 64 KiB slot of their die from REBUILD_BASE + 4 MiB, and only the units that read OK are
  // copied to their place
  localparam int unsigned RunSlotsShift = 22;
  localparam int unsigned RunSlotShift = 16;
  // One presence byte per checkpoint part unit, from REBUILD_BASE + 8 MiB
  localparam int unsigned PresenceShift = 23;

  // Superblock table image entry, one AXI word per superblock
  localparam int unsigned SbtWordShift = 5;

  // One picked superblock, handed from the footer step to the scan
  typedef struct packed {
    logic [1:0]           stream;
    sb_id_t               sb;
    logic [AreaWidth-1:0] area;
  } image_job_t;

  // Rebuild steps, in order
  typedef enum logic [4:0] {
    StIdle,
    StClear,
    StAnchorWalk,
    StAnchorRead,
    StAnchorWord,
    StRecordRead,
    StRecordWords,
    StPartsClear,
    StPartsWalk,
    StPartsCheck,
    StHeaderWalk,
    StOrder,
    StImage,
    StFooterDrain,
    StMerge,
    StSetDrain,
    StClean,
    StCount,
    StPlace,
    StSeqLoad,
    StCkpt,
    StCkptWait,
    StFail
  } rebuild_step_e;

  function automatic logic [NumDies-1:0] dies_in_use(logic [3:0] channels, logic [3:0] dies_per_channel);
    logic [NumDies-1:0] mask;
    for (int d = 0; d < NumDies; d++) begin
      mask[d] = (4'(d % NumChannels) < channels) && (4'(d / NumChannels) < dies_per_channel);
    end
    return mask;
  endfunction

  // One superblock as the header scan found it, with its place in its stream's replay order
  typedef struct packed {
    logic         valid;
    stream_e      stream;
    erase_count_t erase_count;
    sb_id_t       prev_sb;
    seq_t         open_seq;
    logic         replay;
    logic         chained;
    sb_id_t       next_sb;
  } sb_link_t;

endpackage
