// Cover points of the test plan, bound into the top-level testbench for the coverage build

module hsw_tb_cover
  import hsw_pkg::*;
  import hsw_tb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni
);

  // A trim this long spans several superblocks on every test geometry
  localparam int unsigned LargeTrim = 1024;

  localparam logic [11:0] RegExcStatus = 12'h060;
  localparam logic [11:0] RegExcData = 12'h064;

  // Flash-op tracking per channel
  typedef struct packed {
    fop_opcode_e              opcode;
    logic [NumPlanes-1:0]     plane_mask;
    logic [PageWidth-1:0]     page;
    spare_type_e              stype;
  } op_note_t;

  logic [NumChannels-1:0] fail_any;
  logic [NumChannels-1:0] fail_mid_stripe;
  logic [NumChannels-1:0] fail_all_planes;
  logic [NumChannels-1:0] fail_footer;
  logic [NumChannels-1:0] fail_pad;
  logic [NumChannels-1:0] fail_system;
  logic [NumChannels-1:0] erase_fail;
  logic [NumChannels-1:0] read_suspend;

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    op_note_t                  note_q[2**FlashOpIdWidth];
    logic                      req_header_q;
    logic                      req_first_unit_q;
    logic [FlashOpIdWidth-1:0] req_op_id_q;
    logic                      sts_header_q;
    fop_req_beat_t             req_beat;
    fop_sts_beat_t             sts_beat;
    fop_hdr_t                  req_hdr;
    fop_unit_t                 req_unit;
    fop_sts_hdr_t              sts_hdr;
    logic                      req_fire;
    logic                      sts_fire;
    logic                      sts_first;
    op_note_t                  note;
    logic                      plane_failed;
    logic                      every_plane_failed;

    assign req_beat = hsw_tb_top.fop_req[ch];
    assign sts_beat = hsw_tb_top.fop_sts[ch];
    assign req_fire = hsw_tb_top.fop_req_valid[ch] && hsw_tb_top.fop_req_ready[ch];
    assign sts_fire = hsw_tb_top.fop_sts_valid[ch] && hsw_tb_top.fop_sts_ready[ch];
    assign sts_first = sts_fire && sts_header_q;
    assign req_hdr = fop_hdr_t'(req_beat.data[FopHdrWidth-1:0]);
    assign req_unit = fop_unit_t'(req_beat.data);
    assign sts_hdr = fop_sts_hdr_t'(sts_beat.data[FopStsHdrWidth-1:0]);
    assign note = note_q[sts_hdr.op_id];

    always_comb begin
      plane_failed = 1'b0;
      every_plane_failed = 1'b1;
      for (int plane = 0; plane < NumPlanes; plane++) begin
        if (note.plane_mask[plane]) begin
          if (sts_hdr.plane_result[plane] == 3'(FopProgramFail)) plane_failed = 1'b1;
          else every_plane_failed = 1'b0;
        end
      end
    end

    // Header and first unit of each request
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_header_q <= 1'b1;
        req_first_unit_q <= 1'b0;
        sts_header_q <= 1'b1;
      end else begin
        if (req_fire) begin
          req_header_q <= req_beat.last;
          req_first_unit_q <= req_header_q && !req_beat.last;
          if (req_header_q) begin
            req_op_id_q <= req_hdr.op_id;
            note_q[req_hdr.op_id] <= '{opcode: req_hdr.opcode, plane_mask: req_hdr.plane_mask, page: req_hdr.page,
                                       stype: SpareData};
          end else if (req_first_unit_q) begin
            note_q[req_op_id_q].stype <= req_unit.spare.stype;
          end
        end
        if (sts_fire) sts_header_q <= sts_beat.last;
      end
    end

    // Failures and suspends seen at the port
    assign fail_any[ch] = sts_first && note.opcode == FopProgram && plane_failed;
    assign fail_mid_stripe[ch] = fail_any[ch] && note.page != '0 && note.stype == SpareData;
    assign fail_all_planes[ch] = fail_any[ch] && every_plane_failed;
    assign fail_footer[ch] = fail_any[ch] && note.stype == SpareFooter;
    assign fail_pad[ch] = fail_any[ch] && note.stype == SparePad;
    assign fail_system[ch] = fail_any[ch] && (note.stype == SpareJournal || note.stype == SpareCheckpoint);
    assign erase_fail[ch] = sts_first && note.opcode == FopErase && sts_hdr.result == FopEraseFail;
    assign read_suspend[ch] = req_fire && req_header_q && req_hdr.opcode == FopRead && req_hdr.suspend_ok;
  end

  // Host ports
  host_cmd_t cmd;
  host_cpl_t cpl;
  logic      cmd_fire;
  logic      cpl_done;

  assign cmd = hsw_tb_top.hcmd;
  assign cpl = hsw_tb_top.hcpl;
  assign cmd_fire = hsw_tb_top.hcmd_valid && hsw_tb_top.hcmd_ready;
  assign cpl_done = hsw_tb_top.hcpl_valid && hsw_tb_top.hcpl_ready && cpl.kind == CplCmdDone;

  // Block state
  logic trim_walking;
  logic gc_cas_lost;
  logic rpl_done;
  logic rpl_landed;

  always_comb begin
    trim_walking = 1'b0;
    for (int window = 0; window < TrimWindows; window++)
      if (hsw_tb_top.u_dut.trim_win[window].active) trim_walking = 1'b1;
  end

  assign gc_cas_lost = hsw_tb_top.u_dut.gc_map_rsp_valid && !hsw_tb_top.u_dut.gc_map_rsp.landed;
  assign rpl_done = hsw_tb_top.u_dut.rpl_rsp_valid;
  assign rpl_landed = hsw_tb_top.u_dut.rpl_rsp.landed;

  // APB reads of the exception registers
  logic       apb_read;
  logic [3:0] exc_code;

  assign apb_read = hsw_tb_top.psel && hsw_tb_top.penable && hsw_tb_top.pready && !hsw_tb_top.pwrite;
  assign exc_code = hsw_tb_top.prdata[31:28];

  // Requirements' corner cases
  RelocLostToWrite: cover property (@(posedge clk_i) disable iff (!rst_ni) gc_cas_lost && !trim_walking);
  RelocLostToTrim: cover property (@(posedge clk_i) disable iff (!rst_ni) gc_cas_lost && trim_walking);
  ProgramFailMidStripe: cover property (@(posedge clk_i) disable iff (!rst_ni) |fail_mid_stripe);
  ReplaceLanded: cover property (@(posedge clk_i) disable iff (!rst_ni) rpl_done && rpl_landed);
  ReplaceDiscarded: cover property (@(posedge clk_i) disable iff (!rst_ni) rpl_done && !rpl_landed);
  TrimLargeUrgent: cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_fire && cmd.opcode == HostTrim && cmd.count >= LargeTrim && hsw_tb_top.u_dut.gc_urgent);
  ReadHostBuffer: cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_done && cpl.status == StatusBufferHit && !is_gc_handle(cpl.buf_handle));

  // Power cuts and resets in mid-traffic, judged by the die model at the reset edge
  always @(negedge rst_ni) if (cycle > 2) begin
    CutBeforeFooter: cover (hsw_tb_top.u_flash.event_count("data_full") != 0 &&
                            !hsw_tb_top.u_flash.footer_started.exists(hsw_tb_top.u_flash.last_full_block));
    CutDuringFooter: cover (hsw_tb_top.u_flash.event_count("footer_accept") >
                            hsw_tb_top.u_flash.event_count("footer_done"));
    CutDuringCheckpoint: cover (hsw_tb_top.u_dut.ckpt_busy);
    CutMidTraffic: cover (hsw_tb_top.u_host.outstanding.num() != 0);
    CutDuringRebuild: cover (hsw_tb_top.u_dut.rebuild_busy);
  end

  // Review cases
  ReadGcBuffer: cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_done && cpl.status == StatusBufferHit && is_gc_handle(cpl.buf_handle));
  CheckpointDuringTrim: cover property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(hsw_tb_top.u_dut.ckpt_busy) && trim_walking);
  EraseWaitsRead: cover property (@(posedge clk_i) disable iff (!rst_ni)
    hsw_tb_top.u_dut.rdq_rsp_valid && hsw_tb_top.u_dut.rdq_busy);
  ReadSuspendsErase: cover property (@(posedge clk_i) disable iff (!rst_ni) |read_suspend);
  SequenceCrosses32: cover property (@(posedge clk_i) disable iff (!rst_ni)
    $past(hsw_tb_top.u_dut.seq_cur) != '0 && $past(hsw_tb_top.u_dut.seq_cur[63:32]) == '0 &&
    hsw_tb_top.u_dut.seq_cur[63:32] != '0);
  MshrsAllUsed: cover property (@(posedge clk_i) disable iff (!rst_ni)
    32'(hsw_tb_top.u_dut.u_map.u_cache.mshr_used_q) == MapMshrs);
  FillsAt32: cover property (@(posedge clk_i) disable iff (!rst_ni)
    32'(hsw_tb_top.u_dut.u_map.u_cache.fills_outstanding_q) >= 32);
  ProgramFailOneDie: cover property (@(posedge clk_i) disable iff (!rst_ni)
    |fail_any && geo_channels == 1 && geo_dies_per_channel == 1);
  UrgentEntered: cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(hsw_tb_top.u_dut.gc_urgent));
  CheckpointInUrgent: cover property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(hsw_tb_top.u_dut.ckpt_busy) && hsw_tb_top.u_dut.gc_urgent);

  // Failures, errors and recovery
  ProgramFailAllPlanes: cover property (@(posedge clk_i) disable iff (!rst_ni) |fail_all_planes);
  ProgramFailFooter: cover property (@(posedge clk_i) disable iff (!rst_ni) |fail_footer);
  ProgramFailPad: cover property (@(posedge clk_i) disable iff (!rst_ni) |fail_pad);
  ProgramFailSystem: cover property (@(posedge clk_i) disable iff (!rst_ni) |fail_system);
  EraseFail: cover property (@(posedge clk_i) disable iff (!rst_ni) |erase_fail);
  HostReadUncorrectable: cover property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_done && cpl.status == StatusUncorrectable);
  CommandInvalid: cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_done && cpl.status == StatusInvalid);
  DramErrorResponse: cover property (@(posedge clk_i) disable iff (!rst_ni)
    (hsw_tb_top.axi_rvalid && hsw_tb_top.axi_rready && hsw_tb_top.axi_r.resp != 2'b00) ||
    (hsw_tb_top.axi_bvalid && hsw_tb_top.axi_bready && hsw_tb_top.axi_b.resp != 2'b00));
  ExceptionOverflow: cover property (@(posedge clk_i) disable iff (!rst_ni)
    apb_read && hsw_tb_top.paddr == RegExcStatus && hsw_tb_top.prdata[31]);
  RebuildDone: cover property (@(posedge clk_i) disable iff (!rst_ni) hsw_tb_top.u_dut.rebuild_done);
  RebuildFailed: cover property (@(posedge clk_i) disable iff (!rst_ni) hsw_tb_top.u_dut.rebuild_fail);
  WearVictim: cover property (@(posedge clk_i) disable iff (!rst_ni)
    hsw_tb_top.u_dut.stat_all[StatVictimWear] != '0);
  RefreshVictim: cover property (@(posedge clk_i) disable iff (!rst_ni)
    hsw_tb_top.u_dut.stat_all[StatVictimRefresh] != '0);

  // Exception codes as firmware pops them
  for (genvar code = 1; code <= 9; code++) begin : g_exception
    ExceptionRead: cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && hsw_tb_top.paddr == RegExcData && exc_code == 4'(code));
  end

  // An APB access in the first cycle after reset
  logic reset_seen_q;

  always_ff @(posedge clk_i) reset_seen_q <= !rst_ni;

  ApbFirstCycle: cover property (@(posedge clk_i) reset_seen_q && rst_ni && hsw_tb_top.psel);

endmodule

bind hsw_tb_top hsw_tb_cover u_cover (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
