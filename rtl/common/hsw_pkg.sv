// Hacksaw-FTL shared types and build constants
package hsw_pkg;

  // Build geometry
  localparam int unsigned NumChannels = 8;
  localparam int unsigned DiesPerChannel = 8;
  localparam int unsigned NumDies = NumChannels * DiesPerChannel;
  localparam int unsigned NumPlanes = 4;
  localparam int unsigned UnitsPerPage = 4;
  localparam int unsigned DiePageUnits = NumPlanes * UnitsPerPage;
  localparam int unsigned MaxBlocks = 4096;
  localparam int unsigned MaxPages = 1024;
  localparam int unsigned NumSuperblocks = MaxBlocks;
  localparam int unsigned UnitsPerPageRow = NumDies * DiePageUnits;

  // Field widths
  localparam int unsigned LbaWidth = 32;
  localparam int unsigned PpaWidth = 32;
  localparam int unsigned SeqWidth = 64;
  localparam int unsigned BlockWidth = 12;
  localparam int unsigned PageWidth = 10;
  localparam int unsigned DieWidth = 6;
  localparam int unsigned ChannelWidth = 3;
  localparam int unsigned DieInChannelWidth = 3;
  localparam int unsigned PlaneWidth = 2;
  localparam int unsigned UnitWidth = 2;
  localparam int unsigned SbOffsetWidth = PageWidth + DieWidth + PlaneWidth + UnitWidth;
  localparam int unsigned TagWidth = 16;
  localparam int unsigned HandleWidth = 32;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned SbCountWidth = SbOffsetWidth + 1;
  localparam int unsigned SbIdWidth = BlockWidth;
  localparam int unsigned BadMaskWidth = NumDies * NumPlanes;

  // Table sizes
  localparam int unsigned CmdSlots = 64;
  localparam int unsigned CmdIdWidth = $clog2(CmdSlots);
  localparam int unsigned WriteCreditLimit = 56;
  localparam int unsigned TrimWindows = 4;
  localparam int unsigned MapCacheLines = 1024;
  localparam int unsigned MapCacheWays = 4;
  localparam int unsigned MapCacheSets = MapCacheLines / MapCacheWays;
  localparam int unsigned MapLineEntries = 16;
  localparam int unsigned MapMshrs = 48;
  localparam int unsigned RelocSlots = 128;
  localparam int unsigned RelocIdWidth = $clog2(RelocSlots);
  localparam int unsigned GcReadSlots = 32;
  localparam int unsigned GcReadIdWidth = $clog2(GcReadSlots);
  localparam int unsigned FlashOps = 256;
  localparam int unsigned FlashOpIdWidth = 9;
  localparam int unsigned HostReadOpBase = 256;
  localparam int unsigned StageEntriesPerChannel = 64;
  localparam int unsigned StageIdWidth = $clog2(NumChannels * StageEntriesPerChannel);
  localparam int unsigned PinWidth = 8;
  localparam int unsigned MapReqIdWidth = 8;
  localparam int unsigned FreeCountWidth = BlockWidth + 1;
  localparam int unsigned SlotCountWidth = 6;
  localparam int unsigned RecQueueDepth = 128;
  localparam int unsigned BitmapChunkWidth = 12;

  // Reserved map values
  localparam logic [PpaWidth-1:0] PpaUnmapped = 32'hFFFF_FFFF;
  localparam logic [PpaWidth-1:0] PpaUncorrectable = 32'hFFFF_FFFE;

  // AXI
  localparam int unsigned AxiAddrWidth = 40;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiIdWidth = 8;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;

  // APB
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  typedef logic [LbaWidth-1:0] lba_t;
  typedef logic [PpaWidth-1:0] ppa_t;
  typedef logic [SeqWidth-1:0] seq_t;
  typedef logic [SbIdWidth-1:0] sb_id_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [HandleWidth-1:0] handle_t;
  typedef logic [DieWidth-1:0] die_t;
  typedef logic [SbCountWidth-1:0] sb_count_t;
  typedef logic [BadMaskWidth-1:0] bad_mask_t;
  typedef logic [AxiAddrWidth-1:0] dram_addr_t;

  // Physical address, die = {die_in_channel, channel} so consecutive die-pages change channel first
  typedef struct packed {
    logic [BlockWidth-1:0] block;
    logic [PageWidth-1:0]  page;
    logic [DieWidth-1:0]   die;
    logic [PlaneWidth-1:0] plane;
    logic [UnitWidth-1:0]  unit;
  } ppa_fields_t;

  typedef enum logic [1:0] {
    StreamHost = 2'd0,
    StreamGc   = 2'd1,
    StreamCold = 2'd2,
    StreamSys  = 2'd3
  } stream_e;

  localparam int unsigned NumStreams = 4;

  // ---------------------------------------------------------------------------
  // Host command and completion port
  typedef enum logic [1:0] {
    HostRead  = 2'd0,
    HostWrite = 2'd1,
    HostTrim  = 2'd2,
    HostFlush = 2'd3
  } host_op_e;

  typedef struct packed {
    host_op_e               opcode;
    logic                   fua;
    tag_t                   tag;
    lba_t                   lba;
    logic [CountWidth-1:0]  count;
    handle_t                buf_handle;
  } host_cmd_t;

  typedef enum logic {
    CplCmdDone    = 1'b0,
    CplBufRelease = 1'b1
  } cpl_kind_e;

  typedef enum logic [2:0] {
    StatusOk            = 3'd0,
    StatusUnmapped      = 3'd1,
    StatusBufferHit     = 3'd2,
    StatusUncorrectable = 3'd3,
    StatusInvalid       = 3'd4
  } cpl_status_e;

  typedef struct packed {
    cpl_kind_e   kind;
    tag_t        tag;
    cpl_status_e status;
    handle_t     buf_handle;
  } host_cpl_t;

  // ---------------------------------------------------------------------------
  // Flash-operation port, one per channel
  typedef enum logic [1:0] {
    FopRead    = 2'd0,
    FopProgram = 2'd1,
    FopErase   = 2'd2
  } fop_opcode_e;

  typedef enum logic [2:0] {
    FopOk            = 3'd0,
    FopProgramFail   = 3'd1,
    FopEraseFail     = 3'd2,
    FopUncorrectable = 3'd3,
    FopErased        = 3'd4
  } fop_result_e;

  typedef enum logic [1:0] {
    DataRefHost = 2'd0,
    DataRefGc   = 2'd1,
    DataRefDram = 2'd2,
    DataRefPad  = 2'd3
  } data_ref_kind_e;

  typedef struct packed {
    data_ref_kind_e kind;
    dram_addr_t     addr;
  } data_ref_t;

  typedef enum logic [2:0] {
    SpareData       = 3'd0,
    SparePad        = 3'd1,
    SpareFooter     = 3'd2,
    SpareJournal    = 3'd3,
    SpareCheckpoint = 3'd4,
    SpareAnchor     = 3'd5,
    SpareTorn       = 3'd7
  } spare_type_e;

  localparam int unsigned SpareAuxWidth = 24;

  typedef struct packed {
    spare_type_e               stype;
    stream_e                   stream;
    logic [2:0]                flags;
    logic [SpareAuxWidth-1:0]  aux;
    lba_t                      lba;
    seq_t                      seq;
  } spare_t;

  typedef struct packed {
    logic [FlashOpIdWidth-1:0] op_id;
    fop_opcode_e               opcode;
    die_t                      die;
    logic [NumPlanes-1:0]      plane_mask;
    logic [BlockWidth-1:0]     block;
    logic [PageWidth-1:0]      page;
    logic [DiePageUnits-1:0]   unit_mask;
    logic                      suspend_ok;
  } fop_hdr_t;

  typedef struct packed {
    data_ref_t data_ref;
    spare_t    spare;
  } fop_unit_t;

  localparam int unsigned FopHdrWidth = $bits(fop_hdr_t);
  localparam int unsigned FopUnitWidth = $bits(fop_unit_t);

  // A request is a header beat followed by one beat per unit in unit_mask (read and program),
  // lowest unit first. The header sits in the low bits of its beat.
  typedef struct packed {
    logic                    last;
    logic [FopUnitWidth-1:0] data;
  } fop_req_beat_t;

  typedef struct packed {
    logic [FlashOpIdWidth-1:0]     op_id;
    fop_result_e                   result;
    logic [NumPlanes-1:0][2:0]     plane_result;
  } fop_sts_hdr_t;

  typedef struct packed {
    fop_result_e result;
    spare_t      spare;
  } fop_sts_unit_t;

  localparam int unsigned FopStsHdrWidth = $bits(fop_sts_hdr_t);
  localparam int unsigned FopStsUnitWidth = $bits(fop_sts_unit_t);

  // A status is a header beat, followed for reads by one beat per unit in unit_mask
  typedef struct packed {
    logic                       last;
    logic [FopStsUnitWidth-1:0] data;
  } fop_sts_beat_t;

  // ---------------------------------------------------------------------------
  // AXI4 master channels
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    dram_addr_t            addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } axi_r_t;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize32B = 3'd5;

  // DRAM client port inside the block: one request is one AXI burst
  localparam int unsigned DramLocalIdWidth = 5;
  typedef struct packed {
    logic                    write;
    dram_addr_t              addr;
    logic [7:0]              len;
    logic [DramLocalIdWidth-1:0] id;
  } dram_req_t;

  localparam int unsigned DramClients = 8;
  localparam int unsigned DramClientWidth = $clog2(DramClients);

  typedef enum logic [2:0] {
    DramClientMapCache = 3'd0,
    DramClientValid    = 3'd1,
    DramClientSbMgr    = 3'd2,
    DramClientFill     = 3'd3,
    DramClientJournal  = 3'd4,
    DramClientCkpt     = 3'd5,
    DramClientRebuild  = 3'd6,
    DramClientFooter   = 3'd7
  } dram_client_e;

  // ---------------------------------------------------------------------------
  // Map ops
  typedef enum logic [2:0] {
    MapRead     = 3'd0,
    MapExchange = 3'd1,
    MapCas      = 3'd2,
    MapUnmap    = 3'd3,
    MapSet      = 3'd4,
    MapClean    = 3'd5,
    MapCasUncorrectable = 3'd6
  } map_op_e;

  typedef struct packed {
    map_op_e                  op;
    lba_t                     lba;
    ppa_t                     expect_ppa;
    stream_e                  stream;
    handle_t                  handle;
    logic                     fua;
    logic [MapReqIdWidth-1:0] id;
  } map_req_t;

  typedef struct packed {
    logic [MapReqIdWidth-1:0] id;
    logic                     landed;
    ppa_t                     old_ppa;
    ppa_t                     new_ppa;
    seq_t                     seq;
  } map_rsp_t;

  typedef enum logic [1:0] {
    CommitWrite   = 2'd0,
    CommitReloc   = 2'd1,
    CommitUnmap   = 2'd2,
    CommitReplace = 2'd3
  } commit_kind_e;

  typedef struct packed {
    commit_kind_e kind;
    lba_t         lba;
    ppa_t         old_ppa;
    ppa_t         new_ppa;
    seq_t         seq;
    stream_e      stream;
    handle_t      handle;
    logic         fua;
  } commit_rec_t;

  typedef struct packed {
    logic                      active;
    lba_t                      cursor;
    lba_t                      last;
  } trim_window_t;

  typedef struct packed {
    lba_t                     lba;
    logic [CountWidth-1:0]    count;
    logic [CmdIdWidth-1:0]    cmd_id;
  } trim_req_t;

  // ---------------------------------------------------------------------------
  // Host read to the flash scheduler
  typedef struct packed {
    ppa_t                  ppa;
    handle_t               buf_handle;
    logic [CmdIdWidth-1:0] cmd_id;
  } host_read_req_t;

  typedef struct packed {
    logic [CmdIdWidth-1:0] cmd_id;
    fop_result_e           result;
    spare_t                spare;
  } host_read_cpl_t;

  // Staged-buffer lookup for reads
  typedef struct packed {
    logic                  hit;
    handle_t               buf_handle;
    logic [StageIdWidth-1:0] stage_id;
  } buf_lookup_rsp_t;

  // GC read of one die-page
  localparam int unsigned GcBufIdxWidth = 9;

  typedef struct packed {
    die_t                                          die;
    logic [BlockWidth-1:0]                         block;
    logic [PageWidth-1:0]                          page;
    logic [DiePageUnits-1:0]                       unit_mask;
    logic [DiePageUnits-1:0][GcBufIdxWidth-1:0]    buf_idx;
    logic [GcReadIdWidth-1:0]                      gc_id;
  } gc_read_req_t;

  typedef struct packed {
    logic [GcReadIdWidth-1:0]    gc_id;
    logic [$clog2(DiePageUnits)-1:0] unit;
    logic                        last;
    fop_result_e                 result;
    spare_t                      spare;
  } gc_read_beat_t;

  // Program of one staged die-page
  typedef struct packed {
    stream_e                 stream;
    die_t                    die;
    logic [NumPlanes-1:0]    plane_mask;
    logic [BlockWidth-1:0]   block;
    logic [PageWidth-1:0]    page;
    logic [DiePageUnits-1:0] unit_mask;
    logic [StageIdWidth-1:0] stage_id;
  } prog_req_t;

  typedef struct packed {
    logic [StageIdWidth-1:0]      stage_id;
    fop_result_e                  result;
    logic [NumPlanes-1:0][2:0]    plane_result;
  } prog_cpl_t;

  // Erase of one superblock's good blocks on one die
  typedef struct packed {
    die_t                  die;
    logic [NumPlanes-1:0]  plane_mask;
    logic [BlockWidth-1:0] block;
  } erase_req_t;

  typedef struct packed {
    die_t                      die;
    logic [BlockWidth-1:0]     block;
    fop_result_e               result;
    logic [NumPlanes-1:0][2:0] plane_result;
  } erase_cpl_t;

  // ---------------------------------------------------------------------------
  // Superblocks
  typedef enum logic [2:0] {
    SbFree     = 3'd0,
    SbOpen     = 3'd1,
    SbClosed   = 3'd2,
    SbVictim   = 3'd3,
    SbErasing  = 3'd4,
    SbRetired  = 3'd5,
    SbReserved = 3'd6
  } sb_state_e;

  localparam int unsigned EraseCountWidth = 16;
  typedef logic [EraseCountWidth-1:0] erase_count_t;

  // open_seq: the last sequence number assigned when the grant was issued, written into the header
  typedef struct packed {
    sb_id_t       sb;
    bad_mask_t    bad_mask;
    erase_count_t erase_count;
    seq_t         open_seq;
  } sb_grant_t;

  // Valid-count change of a closed superblock; the closing event carries the count at close
  typedef struct packed {
    sb_id_t    sb;
    sb_count_t count;
    seq_t      seq;
    logic      closing;
    stream_e   stream;
  } sb_count_evt_t;

  typedef struct packed {
    sb_id_t sb;
    seq_t   seq;
  } sb_seq_evt_t;

  typedef struct packed {
    sb_id_t  sb;
    seq_t    seq;
    stream_e stream;
  } sb_close_evt_t;

  // seq: for a victim already empty at pick, the sequence current at the pick (its erase barrier)
  typedef struct packed {
    sb_id_t    sb;
    sb_count_t count;
    stream_e   stream;
    seq_t      seq;
  } victim_t;

  // ---------------------------------------------------------------------------
  // Exceptions
  typedef enum logic [3:0] {
    ExcNone          = 4'd0,
    ExcConfig        = 4'd1,
    ExcProgramFail   = 4'd2,
    ExcEraseFail     = 4'd3,
    ExcUncorrectable = 4'd4,
    ExcReserveUsed   = 4'd5,
    ExcRebuildFail   = 4'd6,
    ExcGcUncorrect   = 4'd7,
    ExcDramError     = 4'd8,
    ExcRetired       = 4'd9,
    ExcNoGoodBlock   = 4'd10
  } exc_code_e;

  typedef struct packed {
    exc_code_e   code;
    logic [27:0] info;
  } exc_t;

  localparam int unsigned ExcSources = 9;

  // ---------------------------------------------------------------------------
  // Statistics increments, one lane per counter
  localparam int unsigned StatIncWidth = 5;

  typedef enum logic [4:0] {
    StatHostWrites     = 5'd0,
    StatHostReads      = 5'd1,
    StatHostTrims      = 5'd2,
    StatHostFlushes    = 5'd3,
    StatBufferHits     = 5'd4,
    StatMapHits        = 5'd5,
    StatMapMisses      = 5'd6,
    StatRelocLanded    = 5'd7,
    StatRelocDiscarded = 5'd8,
    StatHostUnitsProg  = 5'd9,
    StatGcUnitsProg    = 5'd10,
    StatPadUnitsProg   = 5'd11,
    StatErases         = 5'd12,
    StatVictims        = 5'd13,
    StatUncorrectable  = 5'd14,
    StatThrottleCycles = 5'd15,
    StatColdUnitsProg  = 5'd16,
    StatSysUnitsProg   = 5'd17,
    StatFooterUnits    = 5'd18,
    StatVictimGreedy   = 5'd19,
    StatVictimCostBen  = 5'd20,
    StatVictimWear     = 5'd21,
    StatVictimRefresh  = 5'd22,
    StatRetirements    = 5'd23,
    StatProgramFails   = 5'd24,
    StatEraseFails     = 5'd25,
    StatDramErrors     = 5'd26,
    StatGcUncorrect    = 5'd27
  } stat_e;

  localparam int unsigned NumStats = 32;

  typedef logic [NumStats-1:0][StatIncWidth-1:0] stat_inc_t;

  // ---------------------------------------------------------------------------
  // Wear leveling, refresh and forced victims
  localparam int unsigned WearCountWidth = 16;
  localparam int unsigned WearSpreadWidth = 6;
  localparam int unsigned RefreshCountWidth = 24;
  localparam int unsigned ForceGapWidth = 8;

  typedef enum logic [1:0] {
    ReasonGreedy      = 2'd0,
    ReasonCostBenefit = 2'd1,
    ReasonWear        = 2'd2,
    ReasonRefresh     = 2'd3
  } victim_reason_e;

  // New erase count of a superblock returned to the pool; format returns every superblock with count 0
  typedef struct packed {
    sb_id_t                    sb;
    logic [WearCountWidth-1:0] count;
  } erase_evt_t;

  typedef struct packed {
    logic [WearCountWidth-1:0] max;
    logic [WearCountWidth-1:0] min;
  } erase_range_t;

  typedef struct packed {
    logic [WearSpreadWidth-1:0] wear_spread;
    logic [RefreshCountWidth-1:0]  refresh_reads;
    logic [ForceGapWidth-1:0]   force_gap;
  } wear_cfg_t;

  // DRAM error response: the AXI ID and response of one R beat or B response
  typedef struct packed {
    logic                  write;
    logic [1:0]            resp;
    logic [AxiIdWidth-1:0] id;
  } dram_err_t;

  // ---------------------------------------------------------------------------
  // Configuration from the register file
  typedef struct packed {
    logic                      enable;
    logic [3:0]                channels;
    logic [3:0]                dies_per_channel;
    logic [BlockWidth:0]       blocks_per_plane;
    logic [PageWidth:0]        pages_per_block;
    logic [LbaWidth-1:0]       lba_count;
    dram_addr_t                map_base;
    dram_addr_t                bitmap_base;
    dram_addr_t                bbt_base;
    handle_t                   gc_buf_base;
    logic [8:0]                gc_buf_count;
    logic [FreeCountWidth-1:0] wm_start_on;
    logic [FreeCountWidth-1:0] wm_start_off;
    logic [FreeCountWidth-1:0] wm_urgent_on;
    logic [FreeCountWidth-1:0] wm_urgent_off;
    logic [FreeCountWidth-1:0] wm_reserve;
    logic                      victim_cost_benefit;

    // Durability
    dram_addr_t                footer_base;
    dram_addr_t                journal_base;
    dram_addr_t                ckpt_base;
    dram_addr_t                rebuild_base;
    logic [CountWidth-1:0]     journal_units;
    logic [CountWidth-1:0]     ckpt_interval;
    logic                      ckpt_periodic;
    seq_t                      seq_init;
  } cfg_t;

  // The part of cfg_t that the datapath takes at an accepted FORMAT or REBUILD_CTRL.START and keeps until the next
  typedef struct packed {
    logic [3:0]                channels;
    logic [3:0]                dies_per_channel;
    logic [BlockWidth:0]       blocks_per_plane;
    logic [PageWidth:0]        pages_per_block;
    logic [LbaWidth-1:0]       lba_count;
    dram_addr_t                map_base;
    dram_addr_t                bitmap_base;
    dram_addr_t                bbt_base;
    handle_t                   gc_buf_base;
    logic [8:0]                gc_buf_count;
    logic [FreeCountWidth-1:0] wm_start_on;
    logic [FreeCountWidth-1:0] wm_start_off;
    logic [FreeCountWidth-1:0] wm_urgent_on;
    logic [FreeCountWidth-1:0] wm_urgent_off;
    logic [FreeCountWidth-1:0] wm_reserve;
    dram_addr_t                footer_base;
    dram_addr_t                journal_base;
    dram_addr_t                ckpt_base;
    dram_addr_t                rebuild_base;
    logic [CountWidth-1:0]     journal_units;
    seq_t                      seq_init;
  } drive_cfg_t;

  // Bad-block table of an accepted FORMAT, while the drive it replaces drains and writes rows
  typedef struct packed {
    logic                valid;
    dram_addr_t          base;
    logic [BlockWidth:0] blocks;
  } bbt_next_t;

  // ---------------------------------------------------------------------------
  // Durability: headers, system stream, journal, checkpoints and rebuild

  // Header in the aux fields of page 0 of every block; unit u of a plane holds bits [24u+23:24u]
  localparam sb_id_t SbNone = '1;
  localparam int unsigned HeaderWidth = 96;

  typedef struct packed {
    logic [3:0]   zero;
    erase_count_t erase_count;
    sb_id_t       prev_sb;
    seq_t         open_seq;
  } sb_header_t;

  // Checkpoint parts, in the flags of a checkpoint unit's spare
  typedef enum logic [2:0] {
    CkptPartMap    = 3'd0,
    CkptPartSbt    = 3'd1,
    CkptPartBbt    = 3'd2,
    CkptPartRecord = 3'd3
  } ckpt_part_e;

  // A checkpoint unit's spare lba holds its index below and the low bits of its checkpoint's generation above. The
  // generation tells apart two checkpoints with the same C, which a trim walking across both starts gives.
  localparam int unsigned CkptIndexWidth = 22;
  localparam int unsigned CkptGenWidth = LbaWidth - CkptIndexWidth;

  // One 4 KiB unit handed to the system stream
  typedef enum logic {
    SysClientJournal = 1'b0,
    SysClientCkpt    = 1'b1
  } sys_client_e;

  localparam int unsigned SysTagWidth = 8;

  typedef struct packed {
    sys_client_e            client;
    logic [SysTagWidth-1:0] tag;
    dram_addr_t             src;
    spare_t                 spare;
    logic                   flush;
  } sys_unit_req_t;

  typedef struct packed {
    sys_client_e            client;
    logic [SysTagWidth-1:0] tag;
    ppa_t                   ppa;
    logic                   ok;
  } sys_unit_cpl_t;

  // Journal record, one AXI word
  typedef enum logic [7:0] {
    JrnlEmpty  = 8'd0,
    JrnlTrim   = 8'd1,
    JrnlUncorr = 8'd2,
    JrnlRetire = 8'd3,
    JrnlErase  = 8'd4
  } jrnl_type_e;

  typedef struct packed {
    logic [63:0] zero_high;
    seq_t        seq;
    logic [31:0] c;
    logic [31:0] b;
    logic [31:0] a;
    logic [23:0] zero_low;
    jrnl_type_e  rtype;
  } jrnl_rec_t;

  // Trim record event, in the cycle the trim takes its sequence number
  typedef struct packed {
    lba_t                  lba;
    logic [CountWidth-1:0] count;
    seq_t                  seq;
  } trim_rec_t;

  // Uncorrectable mark committed by GC
  typedef struct packed {
    lba_t lba;
    seq_t seq;
  } unc_rec_t;

  // Plane dropped from a superblock at a page, journaled by failure handling
  typedef struct packed {
    sb_id_t                sb;
    die_t                  die;
    logic [PlaneWidth-1:0] plane;
    logic [PageWidth:0]    page;
  } retire_rec_t;

  // Erase of a superblock with the count it will have, journaled before the erase is issued
  typedef struct packed {
    sb_id_t       sb;
    erase_count_t count;
  } erase_rec_t;

  // Unconditional map write from rebuild: no sequence, no slot, no commit record
  typedef struct packed {
    lba_t lba;
    ppa_t ppa;
  } map_set_req_t;

  // Write-back of every dirty map line whose LBAs meet [first, last]
  typedef struct packed {
    lba_t first;
    lba_t last;
  } map_clean_req_t;

  // Superblock table entry as dumped for a checkpoint and loaded by rebuild
  typedef struct packed {
    sb_id_t       sb;
    sb_state_e    state;
    stream_e      stream;
    erase_count_t erase_count;
    seq_t         open_seq;
    seq_t         close_seq;
  } sb_entry_t;

  // Where a superblock loaded by rebuild goes: table only, the free pool, or the erase path
  typedef enum logic [1:0] {
    SbLoadKeep  = 2'd0,
    SbLoadFree  = 2'd1,
    SbLoadErase = 2'd2
  } sb_load_e;

  // Anchor position handed from rebuild to the checkpoint engine
  typedef struct packed {
    logic                  sb;
    logic [PageWidth:0]    next_page;
    logic [31:0]           generation;
    seq_t                  c;
  } anchor_pos_t;

  // System op to the flash scheduler: reads, programs and erases at explicit addresses for rebuild and the anchor.
  // Unit k moves between flash and DRAM at dram_base + 4096 * k; spare_only reads return spares and drop the data.
  localparam int unsigned SysOpTagWidth = 6;
  localparam int unsigned SysOpBase = HostReadOpBase + NumDies;

  typedef struct packed {
    fop_opcode_e              opcode;
    die_t                     die;
    logic [NumPlanes-1:0]     plane_mask;
    logic [BlockWidth-1:0]    block;
    logic [PageWidth-1:0]     page;
    logic [DiePageUnits-1:0]  unit_mask;
    dram_addr_t               dram_base;
    logic                     spare_only;
    spare_t                   spare;
    logic [SysOpTagWidth-1:0] tag;
  } sysop_req_t;

  // Completion: one header beat (unit ignored), then for reads one beat per unit of unit_mask; last on the final beat
  typedef struct packed {
    logic [SysOpTagWidth-1:0]        tag;
    logic                            header;
    logic [$clog2(DiePageUnits)-1:0] unit;
    logic                            last;
    fop_result_e                     result;
    logic [NumPlanes-1:0][2:0]       plane_result;
    spare_t                          spare;
    die_t                            die;
  } sysop_beat_t;
  // Watermark controller: policy registers and the values it computes
  localparam int unsigned WmQ16 = 16;
  localparam int unsigned ValidTotalWidth = LbaWidth + 1;

  typedef struct packed {
    logic [31:0]               raw_units;
    logic [23:0]               raw_recip;
    logic [5:0]                raw_shift;
    logic [7:0]                start_min;
    logic [7:0]                start_max;
    logic [3:0]                stop_min;
    logic [3:0]                urgent_hyst;
    logic [3:0]                gc_room;
    logic [3:0]                sys_room;
    logic [15:0]               start_gain;
    logic [15:0]               stop_gain;
    logic [FreeCountWidth-1:0] sb_total;
    logic [4:0]                ckpt_sb;
    logic [3:0]                ewma_shift;
    logic [3:0]                kp_shift;
  } wm_cfg_t;

  typedef struct packed {
    logic [WmQ16-1:0]          op_eff;
    logic [WmQ16-1:0]          victim_ratio;
    logic [FreeCountWidth-1:0] start_on;
    logic [FreeCountWidth-1:0] start_off;
    logic [FreeCountWidth-1:0] urgent_on;
    logic [FreeCountWidth-1:0] urgent_off;
  } wm_status_t;

endpackage
