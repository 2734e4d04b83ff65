// APB4 register file, exception queue and statistics. Every transfer completes in its access phase with no wait
// states. Unaligned and unmapped addresses answer PSLVERR and read 0. FORMAT and REBUILD_CTRL.START raise ExcConfig
// on an illegal setting, and a FORMAT refused or ignored leaves CTRL as it was. An accepted one copies the drive's
// settings, which the datapath runs on until the next, and READY rises once it has finished with its checkpoint. The
// exception queue and the statistics counters sit in their own modules.
module hsw_regs
  import hsw_pkg::*;
#(
    parameter bit HotColdEn   = 1'b1,
    parameter bit WearLevelEn = 1'b1,
    parameter bit RefreshEn   = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic [  ApbAddrWidth-1:0] paddr_i,
    input  logic [  ApbDataWidth-1:0] pwdata_i,
    input  logic [ApbDataWidth/8-1:0] pstrb_i,
    input  logic [               2:0] pprot_i,
    output logic                      pready_o,
    output logic [  ApbDataWidth-1:0] prdata_o,
    output logic                      pslverr_o,

    output cfg_t                           cfg_o,
    output bbt_next_t                      bbt_next_o,
    output wear_cfg_t                      wear_cfg_o,
    input  erase_range_t                   erase_range_i,
    output logic                           format_start_o,
    input  logic                           format_busy_i,
    input  logic                           datapath_rst_ni,
    output logic                           ready_o,
    input  logic                           gc_active_i,
    input  logic                           gc_urgent_i,
    input  logic                           throttle_i,
    input  logic      [FreeCountWidth-1:0] free_count_i,
    input  logic      [FreeCountWidth-1:0] free_min_i,
    input  seq_t                           seq_cur_i,
    input  seq_t                           host_durable_i,
    input  stat_inc_t                      stat_i,
    input  logic      [    ExcSources-2:0] exc_valid_i,
    input  exc_t      [    ExcSources-2:0] exc_i,
    output logic                           irq_o,

    // Watermark controller
    output wm_cfg_t    wm_cfg_o,
    input  wm_status_t wm_status_i,
    // Durability control and status
    output logic                           ckpt_request_o,
    input  logic                           ckpt_busy_i,
    input  logic      [              15:0] ckpt_count_i,
    input  seq_t                           last_c_i,
    input  logic      [              31:0] anchor_gen_i,
    output logic                           rebuild_start_o,
    input  logic                           rebuild_done_i,
    input  logic                           rebuild_fail_i,
    input  logic      [               3:0] rebuild_info_i
);

  `include "hsw_assert.svh"

  // Register offsets
  localparam logic [ApbAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrBuild = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrCtrl = 12'h008;
  localparam logic [ApbAddrWidth-1:0] AddrStatus = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] AddrGeoChDie = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrGeoBlocks = 12'h014;
  localparam logic [ApbAddrWidth-1:0] AddrGeoPages = 12'h018;
  localparam logic [ApbAddrWidth-1:0] AddrLbaCount = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] AddrMapBaseLo = 12'h020;
  localparam logic [ApbAddrWidth-1:0] AddrMapBaseHi = 12'h024;
  localparam logic [ApbAddrWidth-1:0] AddrBitmapBaseLo = 12'h028;
  localparam logic [ApbAddrWidth-1:0] AddrBitmapBaseHi = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] AddrBbtBaseLo = 12'h030;
  localparam logic [ApbAddrWidth-1:0] AddrBbtBaseHi = 12'h034;
  localparam logic [ApbAddrWidth-1:0] AddrGcBufBase = 12'h038;
  localparam logic [ApbAddrWidth-1:0] AddrGcBufCount = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] AddrWmStart = 12'h040;
  localparam logic [ApbAddrWidth-1:0] AddrWmUrgent = 12'h044;
  localparam logic [ApbAddrWidth-1:0] AddrWmReserve = 12'h048;
  localparam logic [ApbAddrWidth-1:0] AddrFreeCount = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] AddrSeqLo = 12'h050;
  localparam logic [ApbAddrWidth-1:0] AddrSeqHi = 12'h054;
  localparam logic [ApbAddrWidth-1:0] AddrHostDurableLo = 12'h058;
  localparam logic [ApbAddrWidth-1:0] AddrHostDurableHi = 12'h05C;
  localparam logic [ApbAddrWidth-1:0] AddrExcStatus = 12'h060;
  localparam logic [ApbAddrWidth-1:0] AddrExcData = 12'h064;
  localparam logic [ApbAddrWidth-1:0] AddrExcPop = 12'h068;
  localparam logic [ApbAddrWidth-1:0] AddrRebuildBaseLo = 12'h070;
  localparam logic [ApbAddrWidth-1:0] AddrRebuildBaseHi = 12'h074;
  localparam logic [ApbAddrWidth-1:0] AddrSeqInitLo = 12'h078;
  localparam logic [ApbAddrWidth-1:0] AddrSeqInitHi = 12'h07C;
  localparam logic [ApbAddrWidth-1:0] AddrCkptCtrl = 12'h080;
  localparam logic [ApbAddrWidth-1:0] AddrCkptInterval = 12'h084;
  localparam logic [ApbAddrWidth-1:0] AddrCkptStatus = 12'h088;
  localparam logic [ApbAddrWidth-1:0] AddrRebuildCtrl = 12'h08C;
  localparam logic [ApbAddrWidth-1:0] AddrRebuildStatus = 12'h090;
  localparam logic [ApbAddrWidth-1:0] AddrRebuildCycles = 12'h094;
  localparam logic [ApbAddrWidth-1:0] AddrFooterBaseLo = 12'h098;
  localparam logic [ApbAddrWidth-1:0] AddrFooterBaseHi = 12'h09C;
  localparam logic [ApbAddrWidth-1:0] AddrJournalBaseLo = 12'h0A0;
  localparam logic [ApbAddrWidth-1:0] AddrJournalBaseHi = 12'h0A4;
  localparam logic [ApbAddrWidth-1:0] AddrCkptBaseLo = 12'h0A8;
  localparam logic [ApbAddrWidth-1:0] AddrCkptBaseHi = 12'h0AC;
  localparam logic [ApbAddrWidth-1:0] AddrJournalUnits = 12'h0B0;
  localparam logic [ApbAddrWidth-1:0] AddrWmRawUnits = 12'h0C0;
  localparam logic [ApbAddrWidth-1:0] AddrWmRawRecip = 12'h0C4;
  localparam logic [ApbAddrWidth-1:0] AddrWmSpan = 12'h0C8;
  localparam logic [ApbAddrWidth-1:0] AddrWmGain = 12'h0CC;
  localparam logic [ApbAddrWidth-1:0] AddrWmMeter = 12'h0D0;
  localparam logic [ApbAddrWidth-1:0] AddrWmState = 12'h0D4;
  localparam logic [ApbAddrWidth-1:0] AddrWmStartCur = 12'h0D8;
  localparam logic [ApbAddrWidth-1:0] AddrWmUrgentCur = 12'h0DC;
  localparam logic [ApbAddrWidth-1:0] AddrLastCLo = 12'h0B4;
  localparam logic [ApbAddrWidth-1:0] AddrLastCHi = 12'h0B8;
  localparam logic [ApbAddrWidth-1:0] AddrAnchorGen = 12'h0BC;
  localparam logic [ApbAddrWidth-1:0] AddrStatBase = 12'h100;
  localparam logic [ApbAddrWidth-1:0] AddrStatLast = AddrStatBase + ApbAddrWidth'(8 * NumStats - 4);

  localparam logic [31:0] IdValue = 32'h4853_5701;

  // Writable bits and reset values
  localparam logic [31:0] CtrlMask = 32'h0000_0011;
  localparam logic [31:0] GeoChDieMask = 32'h0000_00FF;
  localparam logic [31:0] GeoChDieReset = 32'h0000_0088;
  localparam logic [31:0] GeoBlocksMask = 32'h0000_1FFF;
  localparam logic [31:0] GeoBlocksReset = 32'h0000_1000;
  localparam logic [31:0] GeoPagesMask = 32'h0000_07FF;
  localparam logic [31:0] GeoPagesReset = 32'h0000_0400;
  localparam logic [31:0] BaseHiMask = 32'h0000_00FF;
  localparam logic [31:0] GcBufCountMask = 32'h0000_01FF;
  localparam logic [31:0] GcBufCountReset = 32'h0000_0080;
  localparam logic [31:0] WmPairMask = 32'h1FFF_1FFF;
  localparam logic [31:0] WmStartReset = 32'h000C_0008;
  localparam logic [31:0] WmUrgentReset = 32'h0006_0004;
  localparam logic [31:0] WmReserveMask = 32'h0000_1FFF;
  localparam logic [31:0] WmReserveReset = 32'h0000_0002;

  // Watermark controller policy
  localparam logic [31:0] WmRawRecipMask = 32'h3FFF_FFFF;
  localparam logic [31:0] WmSpanReset = 32'h1212_1002;
  localparam logic [31:0] WmGainReset = 32'h0004_0000;
  localparam logic [31:0] WmMeterMask = 32'hFF1F_1FFF;
  localparam logic [31:0] WmMeterReset = 32'h3301_0000;

  localparam int unsigned ExcDepth = 16;
  localparam int unsigned ExcPtrWidth = $clog2(ExcDepth);
  localparam int unsigned ExcLanes = ExcSources + 1;
  localparam int unsigned StatIndexWidth = $clog2(NumStats);

  // Byte-enabled write of a masked register
  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] wdata,
                                        logic [3:0] strb, logic [31:0] mask);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[b*8+:8] = strb[b] ? wdata[b*8+:8] : old_value[b*8+:8];
    end
    return merged & mask;
  endfunction

  // APB phases
  logic access;
  logic wr;
  logic rd;
  logic aligned;
  logic in_stat;
  logic mapped;
  logic [StatIndexWidth-1:0] stat_index;
  logic pready_q;
  logic in_durability;

  assign in_durability = (paddr_i inside {AddrRebuildBaseLo, AddrRebuildBaseHi, AddrSeqInitLo, AddrSeqInitHi,
                                          AddrCkptCtrl, AddrCkptInterval, AddrFooterBaseLo, AddrFooterBaseHi,
                                          AddrJournalBaseLo, AddrJournalBaseHi, AddrCkptBaseLo, AddrCkptBaseHi,
                                          AddrJournalUnits, AddrCkptStatus, AddrRebuildCtrl, AddrRebuildStatus,
                                          AddrRebuildCycles, AddrLastCLo, AddrLastCHi, AddrAnchorGen});

  assign access = psel_i && penable_i;
  assign wr = access && pwrite_i;
  assign rd = access && !pwrite_i;
  assign aligned = paddr_i[1:0] == 2'b00;
  assign in_stat = (paddr_i >= AddrStatBase) && (paddr_i <= AddrStatLast);
  logic in_wm;
  assign in_wm = (paddr_i >= AddrWmRawUnits) && (paddr_i <= AddrWmUrgentCur);
  assign stat_index = paddr_i[3+:StatIndexWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = access && !mapped;

  // Writable registers
  logic [31:0] ctrl_q;
  logic [31:0] geo_ch_die_q;
  logic [31:0] geo_blocks_q;
  logic [31:0] geo_pages_q;
  logic [31:0] lba_count_q;
  logic [31:0] map_base_lo_q;
  logic [31:0] map_base_hi_q;
  logic [31:0] bitmap_base_lo_q;
  logic [31:0] bitmap_base_hi_q;
  logic [31:0] bbt_base_lo_q;
  logic [31:0] bbt_base_hi_q;
  logic [31:0] gc_buf_base_q;
  logic [31:0] gc_buf_count_q;
  logic [31:0] wm_start_q;
  logic [31:0] wm_urgent_q;
  logic [31:0] wm_reserve_q;

  // Durability settings
  localparam logic [31:0] JournalUnitsReset = 32'd32;

  logic [31:0] rebuild_base_lo_q;
  logic [31:0] rebuild_base_hi_q;
  logic [31:0] seq_init_lo_q;
  logic [31:0] seq_init_hi_q;
  logic [31:0] ckpt_ctrl_q;
  logic [31:0] ckpt_interval_q;
  logic [31:0] footer_base_lo_q;
  logic [31:0] footer_base_hi_q;
  logic [31:0] journal_base_lo_q;
  logic [31:0] journal_base_hi_q;
  logic [31:0] ckpt_base_lo_q;
  logic [31:0] ckpt_base_hi_q;
  logic [31:0] journal_units_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_base_lo_q <= '0;
      rebuild_base_hi_q <= '0;
      seq_init_lo_q     <= '0;
      seq_init_hi_q     <= '0;
      ckpt_ctrl_q       <= '0;
      ckpt_interval_q   <= '0;
      footer_base_lo_q  <= '0;
      footer_base_hi_q  <= '0;
      journal_base_lo_q <= '0;
      journal_base_hi_q <= '0;
      ckpt_base_lo_q    <= '0;
      ckpt_base_hi_q    <= '0;
      journal_units_q   <= JournalUnitsReset;
    end else if (wr) begin
      unique case (paddr_i)
        AddrRebuildBaseLo: rebuild_base_lo_q <= merge(rebuild_base_lo_q, pwdata_i, pstrb_i, '1);
        AddrRebuildBaseHi: rebuild_base_hi_q <= merge(rebuild_base_hi_q, pwdata_i, pstrb_i, BaseHiMask);
        AddrSeqInitLo: seq_init_lo_q <= merge(seq_init_lo_q, pwdata_i, pstrb_i, '1);
        AddrSeqInitHi: seq_init_hi_q <= merge(seq_init_hi_q, pwdata_i, pstrb_i, '1);
        AddrCkptCtrl: ckpt_ctrl_q <= merge(ckpt_ctrl_q, pwdata_i, pstrb_i, 32'h0000_0002);
        AddrCkptInterval: ckpt_interval_q <= merge(ckpt_interval_q, pwdata_i, pstrb_i, '1);
        AddrFooterBaseLo: footer_base_lo_q <= merge(footer_base_lo_q, pwdata_i, pstrb_i, '1);
        AddrFooterBaseHi: footer_base_hi_q <= merge(footer_base_hi_q, pwdata_i, pstrb_i, BaseHiMask);
        AddrJournalBaseLo: journal_base_lo_q <= merge(journal_base_lo_q, pwdata_i, pstrb_i, '1);
        AddrJournalBaseHi: journal_base_hi_q <= merge(journal_base_hi_q, pwdata_i, pstrb_i, BaseHiMask);
        AddrCkptBaseLo: ckpt_base_lo_q <= merge(ckpt_base_lo_q, pwdata_i, pstrb_i, '1);
        AddrCkptBaseHi: ckpt_base_hi_q <= merge(ckpt_base_hi_q, pwdata_i, pstrb_i, BaseHiMask);
        AddrJournalUnits: journal_units_q <= merge(journal_units_q, pwdata_i, pstrb_i, '1);
        default: ;
      endcase
    end
  end

  drive_cfg_t written;
  assign written.footer_base   = {footer_base_hi_q[7:0], footer_base_lo_q};
  assign written.journal_base  = {journal_base_hi_q[7:0], journal_base_lo_q};
  assign written.ckpt_base     = {ckpt_base_hi_q[7:0], ckpt_base_lo_q};
  assign written.rebuild_base  = {rebuild_base_hi_q[7:0], rebuild_base_lo_q};
  assign written.journal_units = journal_units_q;
  assign written.seq_init      = {seq_init_hi_q, seq_init_lo_q};

  // Format and rebuild refuse a journal of no units, which would leave trims not durable. Format also refuses a first
  // sequence at or above 2^63, so the 64-bit sequence cannot wrap to 0, which stands for none.
  logic journal_legal;
  logic seq_init_legal;

  assign journal_legal  = journal_units_q != '0;
  assign seq_init_legal = !seq_init_hi_q[31];

  // Format control
  logic format_write;
  logic format_go;
  logic geometry_legal;
  logic format_start_q;
  logic format_busy_q;
  logic format_seen_q;
  logic ready_q;
  logic config_error;
  logic bases_legal;
  logic format_legal;
  logic start_legal;

  // FORMAT is ignored while a format or a rebuild runs, and START also while a checkpoint runs or the block is ready
  logic start_write;
  logic block_busy;
  logic rebuild_run_q;

  assign format_write = wr && (paddr_i == AddrCtrl) && pstrb_i[0] && pwdata_i[1];
  assign format_go    = format_write && !block_busy && format_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q           <= '0;
      geo_ch_die_q     <= GeoChDieReset;
      geo_blocks_q     <= GeoBlocksReset;
      geo_pages_q      <= GeoPagesReset;
      lba_count_q      <= '0;
      map_base_lo_q    <= '0;
      map_base_hi_q    <= '0;
      bitmap_base_lo_q <= '0;
      bitmap_base_hi_q <= '0;
      bbt_base_lo_q    <= '0;
      bbt_base_hi_q    <= '0;
      gc_buf_base_q    <= '0;
      gc_buf_count_q   <= GcBufCountReset;
      wm_start_q       <= WmStartReset;
      wm_urgent_q      <= WmUrgentReset;
      wm_reserve_q     <= WmReserveReset;
    end else if (wr) begin
      unique case (paddr_i)
        AddrCtrl: if (!format_write || format_go) ctrl_q <= merge(ctrl_q, pwdata_i, pstrb_i, CtrlMask);
        AddrGeoChDie: geo_ch_die_q <= merge(geo_ch_die_q, pwdata_i, pstrb_i, GeoChDieMask);
        AddrGeoBlocks: geo_blocks_q <= merge(geo_blocks_q, pwdata_i, pstrb_i, GeoBlocksMask);
        AddrGeoPages: geo_pages_q <= merge(geo_pages_q, pwdata_i, pstrb_i, GeoPagesMask);
        AddrLbaCount: lba_count_q <= merge(lba_count_q, pwdata_i, pstrb_i, '1);
        AddrMapBaseLo: map_base_lo_q <= merge(map_base_lo_q, pwdata_i, pstrb_i, '1);
        AddrMapBaseHi: map_base_hi_q <= merge(map_base_hi_q, pwdata_i, pstrb_i, BaseHiMask);
        AddrBitmapBaseLo: bitmap_base_lo_q <= merge(bitmap_base_lo_q, pwdata_i, pstrb_i, '1);
        AddrBitmapBaseHi:
        bitmap_base_hi_q <= merge(bitmap_base_hi_q, pwdata_i, pstrb_i, BaseHiMask);
        AddrBbtBaseLo: bbt_base_lo_q <= merge(bbt_base_lo_q, pwdata_i, pstrb_i, '1);
        AddrBbtBaseHi: bbt_base_hi_q <= merge(bbt_base_hi_q, pwdata_i, pstrb_i, BaseHiMask);
        AddrGcBufBase: gc_buf_base_q <= merge(gc_buf_base_q, pwdata_i, pstrb_i, '1);
        AddrGcBufCount: gc_buf_count_q <= merge(gc_buf_count_q, pwdata_i, pstrb_i, GcBufCountMask);
        AddrWmStart: wm_start_q <= merge(wm_start_q, pwdata_i, pstrb_i, WmPairMask);
        AddrWmUrgent: wm_urgent_q <= merge(wm_urgent_q, pwdata_i, pstrb_i, WmPairMask);
        AddrWmReserve: wm_reserve_q <= merge(wm_reserve_q, pwdata_i, pstrb_i, WmReserveMask);
        default: ;
      endcase
    end
  end

  // Watermark controller registers
  logic [31:0] wm_raw_units_q;
  logic [31:0] wm_raw_recip_q;
  logic [31:0] wm_span_q;
  logic [31:0] wm_gain_q;
  logic [31:0] wm_meter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wm_raw_units_q <= '0;
      wm_raw_recip_q <= '0;
      wm_span_q      <= WmSpanReset;
      wm_gain_q      <= WmGainReset;
      wm_meter_q     <= WmMeterReset;
    end else if (wr) begin
      unique case (paddr_i)
        AddrWmRawUnits: wm_raw_units_q <= merge(wm_raw_units_q, pwdata_i, pstrb_i, '1);
        AddrWmRawRecip: wm_raw_recip_q <= merge(wm_raw_recip_q, pwdata_i, pstrb_i, WmRawRecipMask);
        AddrWmSpan: wm_span_q <= merge(wm_span_q, pwdata_i, pstrb_i, '1);
        AddrWmGain: wm_gain_q <= merge(wm_gain_q, pwdata_i, pstrb_i, '1);
        AddrWmMeter: wm_meter_q <= merge(wm_meter_q, pwdata_i, pstrb_i, WmMeterMask);
        default: ;
      endcase
    end
  end

  assign wm_cfg_o.raw_units   = wm_raw_units_q;
  assign wm_cfg_o.raw_recip   = wm_raw_recip_q[23:0];
  assign wm_cfg_o.raw_shift   = wm_raw_recip_q[29:24];
  assign wm_cfg_o.start_min   = wm_span_q[7:0];
  assign wm_cfg_o.start_max   = wm_span_q[15:8];
  assign wm_cfg_o.stop_min    = wm_span_q[19:16];
  assign wm_cfg_o.urgent_hyst = wm_span_q[23:20];
  assign wm_cfg_o.gc_room     = wm_span_q[27:24];
  assign wm_cfg_o.sys_room    = wm_span_q[31:28];
  assign wm_cfg_o.start_gain  = wm_gain_q[15:0];
  assign wm_cfg_o.stop_gain   = wm_gain_q[31:16];
  assign wm_cfg_o.sb_total    = wm_meter_q[FreeCountWidth-1:0];
  assign wm_cfg_o.ckpt_sb     = wm_meter_q[20:16];
  assign wm_cfg_o.ewma_shift  = wm_meter_q[27:24];
  assign wm_cfg_o.kp_shift    = wm_meter_q[31:28];

  // Settings as written
  assign written.channels         = geo_ch_die_q[3:0];
  assign written.dies_per_channel = geo_ch_die_q[7:4];
  assign written.blocks_per_plane = geo_blocks_q[BlockWidth:0];
  assign written.pages_per_block  = geo_pages_q[PageWidth:0];
  assign written.lba_count        = lba_count_q;
  assign written.map_base         = {map_base_hi_q[7:0], map_base_lo_q};
  assign written.bitmap_base      = {bitmap_base_hi_q[7:0], bitmap_base_lo_q};
  assign written.bbt_base         = {bbt_base_hi_q[7:0], bbt_base_lo_q};
  assign written.gc_buf_base      = gc_buf_base_q;
  assign written.gc_buf_count     = gc_buf_count_q[8:0];
  assign written.wm_start_on      = wm_start_q[FreeCountWidth-1:0];
  assign written.wm_start_off     = wm_start_q[16+:FreeCountWidth];
  assign written.wm_urgent_on     = wm_urgent_q[FreeCountWidth-1:0];
  assign written.wm_urgent_off    = wm_urgent_q[16+:FreeCountWidth];
  assign written.wm_reserve       = wm_reserve_q[FreeCountWidth-1:0];

  // Smallest drive: the superblocks that can hold data must outnumber the reserve and those held back for the
  // anchors, the write points, GC and the closed superblocks of the first checkpoint. That checkpoint fills the
  // system stream's open superblock and CKPT_SB - 1 more, of which the last stays open, and we keep at least one
  // closed. The flag is registered, which is safe because a write of GEO_BLOCKS, WM_RESERVE or WM_METER is at least
  // two cycles ahead of the access phase of the next FORMAT or START.
  localparam int unsigned WritePoints = HotColdEn ? 4 : 3;
  localparam int unsigned HeldBlocks = 2 + 2 * WritePoints + 2;

  logic [4:0]  ckpt_closed;
  logic [13:0] blocks_held;
  logic [13:0] blocks_usable;
  logic        blocks_enough_q;

  assign ckpt_closed   = (wm_meter_q[20:16] > 5'd2) ? wm_meter_q[20:16] - 5'd1 : 5'd1;
  assign blocks_held   = {1'b0, wm_reserve_q[12:0]} + 14'(HeldBlocks) + 14'(ckpt_closed);
  assign blocks_usable = {1'b0, geo_blocks_q[12:0]} - 14'(geo_blocks_q[12:0] == 13'd4096);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) blocks_enough_q <= 1'b0;
    else blocks_enough_q <= blocks_usable > blocks_held;
  end

  assign geometry_legal = (geo_ch_die_q[3:0] >= 4'd1) && (geo_ch_die_q[3:0] <= 4'd8) &&
                          (geo_ch_die_q[7:4] >= 4'd1) && (geo_ch_die_q[7:4] <= 4'd8) &&
                          (geo_blocks_q[12:0] >= 13'd2) && (geo_blocks_q[12:0] <= 13'd4096) &&
                          (geo_pages_q[10:0] >= 11'd4) && (geo_pages_q[10:0] <= 11'd1024) &&
                          (gc_buf_count_q[8:0] >= 9'd16) && blocks_enough_q;
  // Map bursts and footer staging units must not cross a 4 KiB boundary either
  assign bases_legal  = (map_base_lo_q[5:0] == '0) && (footer_base_lo_q[11:0] == '0);
  assign format_legal = geometry_legal && journal_legal && seq_init_legal && bases_legal;
  // Rebuild reads whole 4 KiB units into its scratch, and an AXI burst must not cross a 4 KiB boundary
  assign start_legal  = geometry_legal && journal_legal && bases_legal && (rebuild_base_lo_q[11:0] == '0);

  assign start_write = wr && (paddr_i == AddrRebuildCtrl) && pstrb_i[0] && pwdata_i[0];
  assign block_busy = format_busy_q || rebuild_run_q;
  assign config_error = format_write ? !block_busy && !format_legal :
                        start_write && !block_busy && !ckpt_busy_i && !ready_q && !start_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      format_start_q <= 1'b0;
      format_busy_q  <= 1'b0;
      format_seen_q  <= 1'b0;
      ready_q        <= 1'b0;
    end else begin
      format_start_q <= 1'b0;
      if (rebuild_done_i && rebuild_run_q) ready_q <= 1'b1;
      if (format_go) begin
        format_start_q <= 1'b1;
        format_busy_q  <= 1'b1;
        format_seen_q  <= 1'b0;
        ready_q        <= 1'b0;
      end else if (format_busy_q) begin
        if (format_busy_i) begin
          format_seen_q <= 1'b1;
        end else if (format_seen_q) begin
          format_busy_q <= 1'b0;
          format_seen_q <= 1'b0;
          ready_q       <= 1'b1;
        end
      end
    end
  end

  assign format_start_o = format_start_q;
  assign ready_o = ready_q && ctrl_q[0];

  // Durability control and status
  logic        ckpt_request_q;
  logic        rebuild_start_q;
  logic        rebuild_done_q;
  logic        rebuild_failed_q;
  logic [3:0]  rebuild_info_q;
  logic [31:0] rebuild_cycles_q;
  logic        rebuild_go;

  assign rebuild_go = start_write && !format_write && !block_busy && !ckpt_busy_i && !ready_q && start_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_request_q   <= 1'b0;
      rebuild_start_q  <= 1'b0;
      rebuild_run_q    <= 1'b0;
      rebuild_done_q   <= 1'b0;
      rebuild_failed_q <= 1'b0;
      rebuild_info_q   <= '0;
      rebuild_cycles_q <= '0;
    end else begin
      // A request before READY is dropped, because the anchor position is set only by format or rebuild
      ckpt_request_q  <= wr && (paddr_i == AddrCkptCtrl) && pstrb_i[0] && pwdata_i[0] && ready_q;
      rebuild_start_q <= rebuild_go;
      if (rebuild_go || format_start_q) begin
        rebuild_run_q    <= rebuild_go;
        rebuild_done_q   <= 1'b0;
        rebuild_failed_q <= 1'b0;
        rebuild_info_q   <= '0;
      end else if (rebuild_run_q && (rebuild_done_i || rebuild_fail_i)) begin
        rebuild_run_q    <= 1'b0;
        rebuild_done_q   <= rebuild_done_i;
        rebuild_failed_q <= rebuild_fail_i;
        rebuild_info_q   <= rebuild_fail_i ? rebuild_info_i : '0;
      end
      if (rebuild_go) begin
        rebuild_cycles_q <= '0;
      end else if (rebuild_run_q && rebuild_cycles_q != '1) begin
        rebuild_cycles_q <= rebuild_cycles_q + 1'b1;
      end
    end
  end

  assign ckpt_request_o  = ckpt_request_q;
  assign rebuild_start_o = rebuild_start_q;

  // Settings the datapath runs on. A FORMAT takes its copy at the write, but the drive it replaces drains on the old
  // one, so the copy is installed while the format holds the datapath in reset. START takes its copy at once, since
  // the datapath is idle then.
  localparam drive_cfg_t DriveCfgReset = '{
      channels: GeoChDieReset[3:0],
      dies_per_channel: GeoChDieReset[7:4],
      blocks_per_plane: GeoBlocksReset[BlockWidth:0],
      pages_per_block: GeoPagesReset[PageWidth:0],
      gc_buf_count: GcBufCountReset[8:0],
      wm_start_on: WmStartReset[FreeCountWidth-1:0],
      wm_start_off: WmStartReset[16+:FreeCountWidth],
      wm_urgent_on: WmUrgentReset[FreeCountWidth-1:0],
      wm_urgent_off: WmUrgentReset[16+:FreeCountWidth],
      wm_reserve: WmReserveReset[FreeCountWidth-1:0],
      journal_units: JournalUnitsReset,
      default: '0
  };

  drive_cfg_t format_cfg_q;
  drive_cfg_t drive_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      format_cfg_q <= DriveCfgReset;
    end else if (format_go) begin
      format_cfg_q <= written;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drive_cfg_q <= DriveCfgReset;
    end else if (rebuild_go) begin
      drive_cfg_q <= written;
    end else if (!datapath_rst_ni) begin
      drive_cfg_q <= format_cfg_q;
    end
  end

  // Set while an accepted FORMAT that moves the bad-block table waits for the old drive to drain. Rows written
  // meanwhile go to the new table as well, because firmware copied the rows before those failures.
  logic bbt_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bbt_next_q <= 1'b0;
    end else if (format_go) begin
      bbt_next_q <= written.bbt_base != drive_cfg_q.bbt_base;
    end else if (!datapath_rst_ni) begin
      bbt_next_q <= 1'b0;
    end
  end

  assign bbt_next_o = '{valid: bbt_next_q, base: format_cfg_q.bbt_base, blocks: format_cfg_q.blocks_per_plane};

  // Configuration out. ENABLE, COST_BENEFIT and the periodic checkpoint act at once.
  assign cfg_o.enable              = ctrl_q[0];
  assign cfg_o.channels            = drive_cfg_q.channels;
  assign cfg_o.dies_per_channel    = drive_cfg_q.dies_per_channel;
  assign cfg_o.blocks_per_plane    = drive_cfg_q.blocks_per_plane;
  assign cfg_o.pages_per_block     = drive_cfg_q.pages_per_block;
  assign cfg_o.lba_count           = drive_cfg_q.lba_count;
  assign cfg_o.map_base            = drive_cfg_q.map_base;
  assign cfg_o.bitmap_base         = drive_cfg_q.bitmap_base;
  assign cfg_o.bbt_base            = drive_cfg_q.bbt_base;
  assign cfg_o.gc_buf_base         = drive_cfg_q.gc_buf_base;
  assign cfg_o.gc_buf_count        = drive_cfg_q.gc_buf_count;
  assign cfg_o.wm_start_on         = drive_cfg_q.wm_start_on;
  assign cfg_o.wm_start_off        = drive_cfg_q.wm_start_off;
  assign cfg_o.wm_urgent_on        = drive_cfg_q.wm_urgent_on;
  assign cfg_o.wm_urgent_off       = drive_cfg_q.wm_urgent_off;
  assign cfg_o.wm_reserve          = drive_cfg_q.wm_reserve;
  assign cfg_o.victim_cost_benefit = ctrl_q[4];
  assign cfg_o.footer_base         = drive_cfg_q.footer_base;
  assign cfg_o.journal_base        = drive_cfg_q.journal_base;
  assign cfg_o.ckpt_base           = drive_cfg_q.ckpt_base;
  assign cfg_o.rebuild_base        = drive_cfg_q.rebuild_base;
  assign cfg_o.journal_units       = drive_cfg_q.journal_units;
  assign cfg_o.ckpt_interval       = ckpt_interval_q;
  assign cfg_o.ckpt_periodic       = ckpt_ctrl_q[1];
  assign cfg_o.seq_init            = drive_cfg_q.seq_init;

  // Wear leveling and refresh settings. Fields of options left out of the build read 0 and ignore writes.
  localparam logic [ApbAddrWidth-1:0] AddrWearCtrl = 12'h0E0;
  localparam logic [ApbAddrWidth-1:0] AddrRefreshReads = 12'h0E4;
  localparam logic [ApbAddrWidth-1:0] AddrEraseCount = 12'h0E8;
  localparam logic [31:0] WearCtrlMask = {16'h0, 8'hFF, 2'b0, {6{WearLevelEn}}};
  localparam logic [31:0] WearCtrlReset = 32'h0000_0400;
  localparam logic [31:0] RefreshReadsMask = {8'h0, {24{RefreshEn}}};

  logic [31:0] wear_ctrl_q;
  logic [31:0] refresh_reads_q;

  assign mapped = aligned && (in_stat || in_wm || (paddr_i <= AddrExcPop) || in_durability ||
                              ((paddr_i >= AddrWearCtrl) && (paddr_i <= AddrEraseCount)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wear_ctrl_q     <= WearCtrlReset;
      refresh_reads_q <= '0;
    end else if (wr && (paddr_i == AddrWearCtrl)) begin
      wear_ctrl_q <= merge(wear_ctrl_q, pwdata_i, pstrb_i, WearCtrlMask);
    end else if (wr && (paddr_i == AddrRefreshReads)) begin
      refresh_reads_q <= merge(refresh_reads_q, pwdata_i, pstrb_i, RefreshReadsMask);
    end
  end

  assign wear_cfg_o.wear_spread   = wear_ctrl_q[WearSpreadWidth-1:0];
  assign wear_cfg_o.force_gap     = wear_ctrl_q[8+:ForceGapWidth];
  assign wear_cfg_o.refresh_reads = refresh_reads_q[RefreshCountWidth-1:0];

  // Exception queue
  localparam int unsigned ExcDroppedWidth = 8;

  exc_t [ExcLanes-1:0] lane_exc;
  logic [ExcLanes-1:0] lane_valid;
  logic [ExcPtrWidth:0] exc_count;
  exc_t exc_head;
  logic exc_overflow;
  logic [ExcDroppedWidth-1:0] exc_dropped;

  assign lane_exc   = {exc_t'{code: ExcRebuildFail, info: 28'(rebuild_info_i)}, exc_t'{code: ExcConfig, info: '0}, exc_i};
  assign lane_valid = {rebuild_fail_i && rebuild_run_q, config_error, exc_valid_i};

  hsw_exc_queue #(
      .Lanes       (ExcLanes),
      .Depth       (ExcDepth),
      .DroppedWidth(ExcDroppedWidth)
  ) u_exc_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lane_valid_i(lane_valid),
      .lane_exc_i  (lane_exc),
      .pop_write_i (wr && (paddr_i == AddrExcPop)),
      .count_o     (exc_count),
      .head_o      (exc_head),
      .overflow_o  (exc_overflow),
      .dropped_o   (exc_dropped)
  );

  assign irq_o = exc_count != '0;

  // Statistics
  logic [NumStats-1:0][31:0] stat_lo;
  logic [NumStats-1:0][31:0] stat_hi;
  logic stat_latch;

  assign stat_latch = rd && in_stat && aligned && !paddr_i[2];

  hsw_stats u_stats (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (format_start_q),
      .stat_i       (stat_i),
      .latch_valid_i(stat_latch),
      .latch_index_i(stat_index),
      .count_lo_o   (stat_lo),
      .count_hi_o   (stat_hi)
  );

  // Read data
  logic [31:0] read_value;

  always_comb begin
    read_value = '0;
    if (in_stat) begin
      read_value = paddr_i[2] ? stat_hi[stat_index] : stat_lo[stat_index];
    end else begin
      unique case (paddr_i)
        AddrId: read_value = IdValue;
        AddrBuild: read_value = {29'b0, RefreshEn, WearLevelEn, HotColdEn};
        AddrCtrl: read_value = ctrl_q;
        AddrStatus:
        read_value = {27'b0, throttle_i && ready_o, gc_urgent_i, gc_active_i, format_busy_q, ready_q};
        AddrGeoChDie: read_value = geo_ch_die_q;
        AddrGeoBlocks: read_value = geo_blocks_q;
        AddrGeoPages: read_value = geo_pages_q;
        AddrLbaCount: read_value = lba_count_q;
        AddrMapBaseLo: read_value = map_base_lo_q;
        AddrMapBaseHi: read_value = map_base_hi_q;
        AddrBitmapBaseLo: read_value = bitmap_base_lo_q;
        AddrBitmapBaseHi: read_value = bitmap_base_hi_q;
        AddrBbtBaseLo: read_value = bbt_base_lo_q;
        AddrBbtBaseHi: read_value = bbt_base_hi_q;
        AddrGcBufBase: read_value = gc_buf_base_q;
        AddrGcBufCount: read_value = gc_buf_count_q;
        AddrWmStart: read_value = wm_start_q;
        AddrWmUrgent: read_value = wm_urgent_q;
        AddrWmReserve: read_value = wm_reserve_q;
        AddrFreeCount: read_value = {3'b0, free_min_i, 3'b0, free_count_i};
        AddrSeqLo: read_value = seq_cur_i[31:0];
        AddrSeqHi: read_value = seq_cur_i[63:32];
        AddrHostDurableLo: read_value = host_durable_i[31:0];
        AddrHostDurableHi: read_value = host_durable_i[63:32];
        AddrExcStatus: read_value = {exc_overflow, 7'b0, exc_dropped, 11'b0, exc_count};
        AddrExcData: read_value = exc_head;
        AddrRebuildBaseLo: read_value = rebuild_base_lo_q;
        AddrRebuildBaseHi: read_value = rebuild_base_hi_q;
        AddrSeqInitLo: read_value = seq_init_lo_q;
        AddrSeqInitHi: read_value = seq_init_hi_q;
        AddrCkptCtrl: read_value = ckpt_ctrl_q;
        AddrCkptInterval: read_value = ckpt_interval_q;
        AddrFooterBaseLo: read_value = footer_base_lo_q;
        AddrFooterBaseHi: read_value = footer_base_hi_q;
        AddrJournalBaseLo: read_value = journal_base_lo_q;
        AddrJournalBaseHi: read_value = journal_base_hi_q;
        AddrCkptBaseLo: read_value = ckpt_base_lo_q;
        AddrCkptBaseHi: read_value = ckpt_base_hi_q;
        AddrJournalUnits: read_value = journal_units_q;
        AddrCkptStatus: read_value = {ckpt_count_i, 15'b0, ckpt_busy_i};
        AddrRebuildStatus:
        read_value = {20'b0, rebuild_info_q, 5'b0, rebuild_failed_q, rebuild_done_q, rebuild_run_q};
        AddrRebuildCycles: read_value = rebuild_cycles_q;
        AddrLastCLo: read_value = last_c_i[31:0];
        AddrLastCHi: read_value = last_c_i[63:32];
        AddrAnchorGen: read_value = anchor_gen_i;
        AddrWearCtrl: read_value = wear_ctrl_q;
        AddrRefreshReads: read_value = refresh_reads_q;
        AddrEraseCount: read_value = erase_range_i;
        AddrWmRawUnits: read_value = wm_raw_units_q;
        AddrWmRawRecip: read_value = wm_raw_recip_q;
        AddrWmSpan: read_value = wm_span_q;
        AddrWmGain: read_value = wm_gain_q;
        AddrWmMeter: read_value = wm_meter_q;
        AddrWmState: read_value = {wm_status_i.victim_ratio, wm_status_i.op_eff};
        AddrWmStartCur:
        read_value = {3'b0, wm_status_i.start_off, 3'b0, wm_status_i.start_on};
        AddrWmUrgentCur:
        read_value = {3'b0, wm_status_i.urgent_off, 3'b0, wm_status_i.urgent_on};
        default: read_value = '0;
      endcase
    end
  end

  assign prdata_o = (rd && mapped) ? read_value : '0;

  logic unused_apb;
  assign unused_apb = ^pprot_i;

  // Checks
  `HSW_ASSERT(FormatStartOnePulse, format_start_q |=> !format_start_q)
  `HSW_ASSERT(FormatStartBusy, format_start_q |-> format_busy_q)
  `HSW_ASSERT(ReadyNotDuringFormat, format_busy_q |-> !ready_q)
  `HSW_ASSERT(ReadyNotDuringRebuild, rebuild_run_q |-> !ready_q)
  `HSW_ASSERT(RefusedFormatKeepsCtrl, format_write && !format_go |=> $stable(ctrl_q))
  `HSW_ASSERT(BlocksCheckCurrent, format_write || start_write |-> blocks_enough_q == (blocks_usable > blocks_held))
  `HSW_ASSERT(SettingsKeptWhileRunning, datapath_rst_ni && !rebuild_go |=> $stable(drive_cfg_q))
  `HSW_ASSERT(BbtNextOnlyInFormat, bbt_next_q |-> format_busy_q)
  `HSW_ASSERT(RebuildResultExpected, rebuild_done_i || rebuild_fail_i |-> rebuild_run_q)
  `HSW_ASSERT_KNOWN(RebuildResultKnown, {rebuild_done_i, rebuild_fail_i})
  `HSW_ASSERT_KNOWN(ExcValidKnown, exc_valid_i)
  `HSW_ASSERT_KNOWN(ApbControlKnown, {psel_i, psel_i && penable_i})
  `HSW_ASSERT(ApbStableAddress, psel_i && !penable_i |=> $stable(paddr_i) && $stable(pwrite_i))
  `HSW_ASSERT(FreeMinNotAboveCount, free_min_i <= free_count_i)

endmodule
