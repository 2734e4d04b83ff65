// Anchor placement for the checkpoint engine
//
// An anchor is one unit programmed in the next page of the current anchor superblock, on the first good plane of the
// first die in placement order whose block has one. A failed program or erase marks its plane bad in the
// superblock's bad-block row, and the next attempt takes the next good plane or die at the next page. When the pages
// run out we erase every good block of the superblock we switch to, and once its first anchor has landed we erase
// the superblock we left, so only one superblock holds anchors. A superblock with no good plane left raises an
// exception and is not used again.
module hsw_ckpt_anchor
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Position
    input logic        format_start_i,
    input logic [31:0] gen_floor_i,
    input logic        anchor_load_valid_i,
    input anchor_pos_t anchor_load_i,

    // Job
    input  logic        start_i,
    input  seq_t        c_i,
    output logic        done_o,
    output logic        placed_o,
    output logic [15:0] count_o,
    output seq_t        last_c_o,
    output logic [31:0] gen_o,
    output logic [31:0] gen_next_o,
    output logic        pair_o,

    // Bad-block row of the current superblock, through the engine's DRAM client
    output logic                    row_read_o,
    output dram_addr_t              row_addr_o,
    input  logic                    row_valid_i,
    input  logic [AxiDataWidth-1:0] row_data_i,
    output logic                    row_write_o,
    output logic [AxiDataWidth-1:0] row_word_o,
    input  logic                    row_write_done_i,

    // System ops
    output logic        sysop_valid_o,
    input  logic        sysop_ready_i,
    output sysop_req_t  sysop_o,
    input  logic        sysop_beat_valid_i,
    input  sysop_beat_t sysop_beat_i,

    // Superblock with no good plane left
    output logic exc_valid_o,
    output exc_t exc_o
);

  `include "hsw_assert.svh"

  localparam dram_addr_t AnchorOffset = dram_addr_t'(33) * dram_addr_t'(4096);
  localparam int unsigned BbtRowBytesLog2 = 5;
  localparam logic [SysOpTagWidth-1:0] ProgramTag = SysOpTagWidth'(32);
  localparam logic [SysOpTagWidth-1:0] EraseTag = SysOpTagWidth'(33);
  localparam int unsigned DicWidth = $clog2(DiesPerChannel);
  localparam int unsigned ChWidth = $clog2(NumChannels);

  typedef enum logic [2:0] {
    AncIdle,
    AncRead,
    AncPick,
    AncErase,
    AncEraseWait,
    AncProgram,
    AncProgramWait,
    AncWrite
  } anc_state_e;

  anc_state_e state_q;
  anc_state_e state_d;
  logic       enter_q;

  // System op in flight and its result
  logic                 sysop_valid_q;
  logic                 op_issue;
  logic                 op_done;
  logic                 op_ok;
  logic [NumPlanes-1:0] op_failed;

  // Position and results
  logic               sb_q;
  logic [PageWidth:0] next_page_q;
  logic               placed_q;
  logic               switching_q;
  logic [1:0]         dead_q;
  logic               old_pending_q;
  logic               old_erase_q;
  logic               target_sb;
  logic [31:0]        gen_q;
  seq_t               last_c_q;
  logic [15:0]        count_q;

  assign gen_next_o = gen_q + 1'b1;
  assign gen_o      = gen_q;
  assign last_c_o   = last_c_q;
  assign count_o    = count_q;

  // Both anchor superblocks can hold anchors from the moment the first anchor of a switch is programmed until the
  // superblock we left is erased. A format must not cut that erase short, so it waits while this is high.
  assign pair_o = old_erase_q || (old_pending_q && (state_q == AncProgramWait));

  // ---------------------------------------------------------------------------
  // Row and the first good plane in placement order, registered because the search spans every die
  bad_mask_t             row_q;
  logic                  row_dirty_q;
  die_t                  first_die;
  logic [NumPlanes-1:0]  first_planes;
  logic [PlaneWidth-1:0] first_plane;
  logic                  first_any;
  die_t                  pick_die_q;
  logic [PlaneWidth-1:0] pick_plane_q;
  logic                  pick_any_q;
  logic [1:0]            settle_q;

  always_comb begin
    first_die = '0;
    first_planes = '0;
    first_any = 1'b0;
    for (int dic = DiesPerChannel - 1; dic >= 0; dic--) begin
      for (int ch = NumChannels - 1; ch >= 0; ch--) begin
        if (ch < int'(cfg_i.channels) && dic < int'(cfg_i.dies_per_channel) &&
            row_q[(dic*NumChannels+ch)*NumPlanes+:NumPlanes] != '1) begin
          first_die = die_t'(dic * NumChannels + ch);
          first_planes = ~row_q[(dic*NumChannels+ch)*NumPlanes+:NumPlanes];
          first_any = 1'b1;
        end
      end
    end
    first_plane = '0;
    for (int p = NumPlanes - 1; p >= 0; p--) begin
      if (first_planes[p]) first_plane = PlaneWidth'(p);
    end
  end

  always_ff @(posedge clk_i) begin
    pick_die_q   <= first_die;
    pick_plane_q <= first_plane;
    pick_any_q   <= first_any;
  end

  // Rows and erases name the current superblock, or the one we left while we erase it
  assign target_sb   = sb_q ^ old_erase_q;
  assign row_addr_o  = cfg_i.bbt_base + (dram_addr_t'(target_sb) << BbtRowBytesLog2);
  assign row_read_o  = enter_q && (state_q == AncRead);
  assign row_write_o = enter_q && (state_q == AncWrite);
  assign row_word_o  = AxiDataWidth'(row_q);

  // ---------------------------------------------------------------------------
  // Erase walk over the dies in use, channel first
  logic [ChWidth-1:0]   erase_ch_q;
  logic [DicWidth-1:0]  erase_dic_q;
  die_t                 erase_die;
  logic [NumPlanes-1:0] erase_planes;
  logic                 erase_last;
  logic                 erase_step;

  assign erase_die    = die_t'({erase_dic_q, erase_ch_q});
  assign erase_planes = ~row_q[erase_die*NumPlanes+:NumPlanes];
  assign erase_last   = ((ChWidth + 1)'(erase_ch_q) + 1'b1 >= (ChWidth + 1)'(cfg_i.channels)) &&
                        ((DicWidth + 1)'(erase_dic_q) + 1'b1 >= (DicWidth + 1)'(cfg_i.dies_per_channel));

  // A die with no good plane is passed over in one cycle, one with good planes after its erase
  assign erase_step = ((state_q == AncErase) && !enter_q && (erase_planes == '0)) ||
                      ((state_q == AncEraseWait) && op_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_ch_q  <= '0;
      erase_dic_q <= '0;
    end else if (state_q != AncErase && state_q != AncEraseWait) begin
      erase_ch_q  <= '0;
      erase_dic_q <= '0;
    end else if (erase_step) begin
      if ((ChWidth + 1)'(erase_ch_q) + 1'b1 >= (ChWidth + 1)'(cfg_i.channels)) begin
        erase_ch_q  <= '0;
        erase_dic_q <= erase_dic_q + 1'b1;
      end else begin
        erase_ch_q <= erase_ch_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // System ops
  assign op_issue = ((state_q == AncErase) && !enter_q && (erase_planes != '0) && !sysop_valid_q) ||
                    ((state_q == AncProgram) && enter_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sysop_valid_q <= 1'b0;
    end else if (op_issue) begin
      sysop_valid_q <= 1'b1;
    end else if (sysop_ready_i) begin
      sysop_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_issue && state_q == AncErase) begin
      sysop_o <= '{
          opcode: FopErase,
          die: erase_die,
          plane_mask: erase_planes,
          block: BlockWidth'(target_sb),
          page: '0,
          unit_mask: '0,
          dram_base: '0,
          spare_only: 1'b0,
          spare: '0,
          tag: EraseTag
      };
    end else if (op_issue) begin
      sysop_o <= '{
          opcode: FopProgram,
          die: pick_die_q,
          plane_mask: NumPlanes'(1) << pick_plane_q,
          block: BlockWidth'(sb_q),
          page: next_page_q[PageWidth-1:0],
          unit_mask: DiePageUnits'(1) << (pick_plane_q * UnitsPerPage),
          dram_base: cfg_i.ckpt_base + AnchorOffset,
          spare_only: 1'b0,
          spare: '{stype: SpareAnchor, stream: StreamSys, flags: '0, aux: '0, lba: gen_next_o, seq: c_i},
          tag: ProgramTag
      };
    end
  end

  assign sysop_valid_o = sysop_valid_q;
  assign op_done = sysop_beat_valid_i && sysop_beat_i.header && sysop_beat_i.tag[SysOpTagWidth-1];
  assign op_ok   = sysop_beat_i.result == FopOk;

  always_comb begin
    for (int p = 0; p < NumPlanes; p++) begin
      op_failed[p] = sysop_o.plane_mask[p] && (sysop_beat_i.plane_result[p] != 3'(FopOk));
    end
    // A failure that names no plane takes every plane of the op
    if (!op_ok && op_failed == '0) op_failed = sysop_o.plane_mask;
  end

  // ---------------------------------------------------------------------------
  // Steps
  logic pick_ready;
  logic full;
  logic other_dead;
  anc_state_e walk_next;
  logic old_done;

  // After the erase of the superblock we left the step is over, after any other walk or row write we pick again
  assign walk_next = old_erase_q ? AncIdle : AncPick;
  assign old_done  = old_erase_q && (state_d == AncIdle) && (state_q != AncIdle);

  assign pick_ready = (state_q == AncPick) && (settle_q == 2'd2);
  assign full       = next_page_q >= cfg_i.pages_per_block;
  assign other_dead = dead_q[!sb_q];

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      AncIdle: if (start_i) state_d = AncRead;
      AncRead: if (row_valid_i) state_d = old_erase_q ? AncErase : AncPick;
      AncPick: begin
        if (pick_ready) begin
          if (!pick_any_q) state_d = other_dead ? AncIdle : AncRead;
          else if (switching_q) state_d = AncErase;
          else if (full) state_d = AncRead;
          else state_d = AncProgram;
        end
      end
      AncErase: begin
        if (!enter_q && erase_planes == '0 && erase_last) state_d = row_dirty_q ? AncWrite : walk_next;
        else if (sysop_valid_q && sysop_ready_i) state_d = AncEraseWait;
      end
      AncEraseWait: begin
        if (op_done) state_d = erase_last ? ((row_dirty_q || !op_ok) ? AncWrite : walk_next) : AncErase;
      end
      AncProgram: if (sysop_valid_q && sysop_ready_i) state_d = AncProgramWait;
      AncProgramWait: if (op_done) state_d = !op_ok ? AncWrite : (old_pending_q ? AncRead : AncIdle);
      AncWrite: if (row_write_done_i) state_d = walk_next;
      default: state_d = AncIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= AncIdle;
      enter_q  <= 1'b0;
      settle_q <= '0;
    end else begin
      state_q  <= state_d;
      enter_q  <= state_d != state_q;
      settle_q <= (state_d != state_q) ? 2'd0 : (settle_q == 2'd2 ? settle_q : settle_q + 1'b1);
    end
  end

  // Row updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_dirty_q <= 1'b0;
    end else if (state_q == AncRead && row_valid_i) begin
      row_dirty_q <= 1'b0;
    end else if (op_done && !op_ok) begin
      row_dirty_q <= 1'b1;
    end else if (state_q == AncWrite && row_write_done_i) begin
      row_dirty_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == AncRead && row_valid_i) begin
      row_q <= bad_mask_t'(row_data_i);
    end else if (op_done && !op_ok) begin
      row_q[sysop_o.die*NumPlanes+:NumPlanes] <= row_q[sysop_o.die*NumPlanes+:NumPlanes] | op_failed;
    end
  end

  // Position, generation and results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_q          <= 1'b0;
      next_page_q   <= '0;
      placed_q      <= 1'b0;
      switching_q   <= 1'b0;
      dead_q        <= '0;
      old_pending_q <= 1'b0;
      old_erase_q   <= 1'b0;
      gen_q         <= '0;
      last_c_q      <= '0;
      count_q       <= '0;
    end else begin
      // The generation carries on through a format, from the value kept over the datapath reset. Old anchors on a
      // plane the rows mark bad are not erased, and must stay below the new drive's.
      if (format_start_i) begin
        sb_q          <= 1'b0;
        next_page_q   <= '0;
        gen_q         <= gen_floor_i;
        last_c_q      <= '0;
        placed_q      <= 1'b0;
        switching_q   <= 1'b0;
        dead_q        <= '0;
        old_pending_q <= 1'b0;
      end else if (anchor_load_valid_i) begin
        sb_q          <= anchor_load_i.sb;
        next_page_q   <= anchor_load_i.next_page;
        gen_q         <= anchor_load_i.generation;
        last_c_q      <= anchor_load_i.c;
        placed_q      <= 1'b1;
        switching_q   <= 1'b0;
        dead_q        <= '0;
        // The other superblock can hold older anchors from before the cut
        old_pending_q <= 1'b1;
      end

      // A superblock with no good plane is given up. The other one is taken and erased even when it holds the
      // newest anchor, because no other place is left.
      if (pick_ready && !pick_any_q) begin
        dead_q[sb_q]  <= 1'b1;
        old_pending_q <= 1'b0;
        if (!other_dead) begin
          sb_q        <= !sb_q;
          next_page_q <= '0;
          placed_q    <= 1'b0;
          switching_q <= 1'b1;
        end
      end

      // A full superblock with no anchor of its own since it was taken is erased again instead of the other one,
      // which still holds the newest valid anchor
      if (pick_ready && pick_any_q && !switching_q && full) begin
        if (placed_q && !other_dead) begin
          sb_q          <= !sb_q;
          old_pending_q <= 1'b1;
        end
        next_page_q <= '0;
        placed_q    <= 1'b0;
        switching_q <= 1'b1;
      end

      if (state_q == AncErase && !enter_q && erase_planes == '0 && erase_last) switching_q <= 1'b0;
      if (state_q == AncEraseWait && op_done && erase_last) switching_q <= 1'b0;

      // The superblock we left is erased once the new one holds an anchor
      if (state_q == AncProgramWait && op_done && op_ok && old_pending_q) old_erase_q <= 1'b1;
      if (old_done) begin
        old_erase_q   <= 1'b0;
        old_pending_q <= 1'b0;
      end

      if (state_q == AncProgramWait && op_done) begin
        next_page_q <= next_page_q + 1'b1;
        if (op_ok) begin
          placed_q <= 1'b1;
          gen_q    <= gen_next_o;
          last_c_q <= c_i;
          count_q  <= count_q + 1'b1;
        end
      end
    end
  end

  // Done: an anchor programmed, or neither superblock has a good plane
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o      <= 1'b0;
      placed_o    <= 1'b0;
      exc_valid_o <= 1'b0;
      exc_o       <= '0;
    end else begin
      done_o      <= (state_q == AncProgramWait && op_done && op_ok && !old_pending_q) || old_done ||
                     (pick_ready && !pick_any_q && other_dead);
      placed_o    <= (state_q == AncProgramWait && op_done && op_ok && !old_pending_q) || old_done;
      exc_valid_o <= pick_ready && !pick_any_q && !dead_q[sb_q];
      exc_o       <= '{code: ExcNoGoodBlock, info: 28'(sb_q)};
    end
  end

  logic unused_anchor;
  assign unused_anchor = ^{sysop_beat_i, cfg_i};

  // Checks
  `HSW_ASSERT(StartWhenIdle, start_i |-> state_q == AncIdle)
  `HSW_ASSERT(BeatExpected, sysop_beat_valid_i |-> state_q inside {AncEraseWait, AncProgramWait})
  `HSW_ASSERT(RowExpected, row_valid_i |-> state_q == AncRead)
  `HSW_ASSERT(NoLoadWhileBusy, anchor_load_valid_i |-> state_q == AncIdle)
  `HSW_ASSERT(ProgramOnGoodPlane, op_issue && state_q == AncProgram |-> pick_any_q && !full)
  `HSW_ASSERT_HANDSHAKE(SysopHandshake, sysop_valid_o, sysop_ready_i, sysop_o)
  `HSW_ASSERT_KNOWN(BeatValidKnown, sysop_beat_valid_i)

endmodule
