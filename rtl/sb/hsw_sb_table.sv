// Superblock table copies for checkpoint dumps
//
// We keep the open sequence with the stream, the close sequence, and mirrors of the manager's state and erase-count
// RAMs, so a dump gets its own read port on every field and reads one entry per cycle without stalling the manager.
// The open entry is written at the grant and the close entry at the close event. A dump answers two cycles after its
// request, with sequences that do not apply to the entry's state read as zero. Rebuild loads and the release queue
// that feeds the manager's erase path sit here as well.
module hsw_sb_table
  import hsw_pkg::*;
#(
    parameter int unsigned ReleaseDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic format_i,
    input logic pool_ready_i,

    // Grants and closes
    input logic          open_valid_i,
    input sb_id_t        open_sb_i,
    input stream_e       open_stream_i,
    input seq_t          open_seq_i,
    input logic          close_valid_i,
    input sb_close_evt_t close_i,

    // Writes of the manager's own tables
    input logic         state_wr_i,
    input sb_id_t       state_sb_i,
    input sb_state_e    state_i,
    input logic         count_wr_i,
    input sb_id_t       count_sb_i,
    input erase_count_t count_i,

    // Rebuild load, with the manager's view of it
    input  logic      load_valid_i,
    output logic      load_ready_o,
    input  sb_entry_t load_i,
    input  sb_load_e  load_place_i,
    output logic      load_take_o,
    output sb_state_e load_state_o,
    output logic      load_free_o,

    // Releases in, and the queue head to the erase path
    input  logic   release_valid_i,
    output logic   release_ready_o,
    input  sb_id_t release_sb_i,
    output logic   release_valid_o,
    output sb_id_t release_sb_o,
    output logic   release_rebuild_o,
    input  logic   release_pop_i,

    // Dump
    input  logic      dump_valid_i,
    input  sb_id_t    dump_sb_i,
    output logic      dump_rsp_valid_o,
    output sb_entry_t dump_rsp_o
);

  `include "hsw_assert.svh"

  typedef struct packed {
    stream_e stream;
    seq_t    seq;
  } open_entry_t;

  // Load decisions
  logic load_take;
  logic load_erase;
  logic release_q_ready;
  logic release_q_push;
  sb_id_t release_q_in;
  logic [$clog2(ReleaseDepth):0] release_count;
  logic pend_room;

  assign load_free_o  = load_place_i == SbLoadFree;
  assign load_erase   = load_place_i == SbLoadErase;
  assign load_ready_o = !format_i && (!load_free_o || pool_ready_i) && (!load_erase || (release_q_ready && pend_room));
  assign load_take    = load_valid_i && load_ready_o;
  assign load_take_o  = load_take;

  // The erase path starts from a closed superblock, so one loaded for erase is recorded as closed
  always_comb begin
    load_state_o = load_i.state;
    if (load_free_o) load_state_o = SbFree;
    if (load_erase) load_state_o = SbClosed;
  end

  // Rebuild erases and checkpoint releases share one queue, and rebuild's entry wins a cycle that both want
  assign release_ready_o = release_q_ready && pend_room && !(load_valid_i && load_erase) && !format_i;
  assign release_q_push  = (load_take && load_erase) || (release_valid_i && release_ready_o);
  assign release_q_in    = (load_take && load_erase) ? load_i.sb : release_sb_i;

  // Superblocks queued for erase that the manager has not yet marked erasing. A dump reads them as erasing, or a
  // checkpoint that dumps the table meanwhile would release one a second time after it has been reused. A slot is
  // freed one cycle after the manager's erasing write, because a dump read in the cycle of that write still returns
  // the old state from the RAM.
  localparam int unsigned PendSlots = 8;

  logic   [PendSlots-1:0] pend_valid_q;
  sb_id_t [PendSlots-1:0] pend_sb_q;
  logic   [$clog2(PendSlots)-1:0] pend_slot;
  logic   [PendSlots-1:0] pend_done;
  logic                   erasing_wr_q;
  sb_id_t                 erasing_sb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erasing_wr_q <= 1'b0;
    end else begin
      erasing_wr_q <= state_wr_i && (state_i == SbErasing);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_wr_i) erasing_sb_q <= state_sb_i;
  end

  always_comb begin
    pend_room = 1'b0;
    pend_slot = '0;
    for (int k = PendSlots - 1; k >= 0; k--) begin
      if (!pend_valid_q[k]) begin
        pend_room = 1'b1;
        pend_slot = ($clog2(PendSlots))'(k);
      end
    end
    for (int k = 0; k < PendSlots; k++) begin
      pend_done[k] = erasing_wr_q && (pend_sb_q[k] == erasing_sb_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
    end else if (format_i) begin
      pend_valid_q <= '0;
    end else begin
      pend_valid_q <= pend_valid_q & ~pend_done;
      if (release_q_push) pend_valid_q[pend_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_q_push) pend_sb_q[pend_slot] <= release_q_in;
  end

  // A rebuild erase is marked, because rebuild has already raised its count and it needs no journal record
  hsw_fifo #(
      .Width(SbIdWidth + 1),
      .Depth(ReleaseDepth)
  ) u_release_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(release_q_push),
      .push_ready_o(release_q_ready),
      .push_data_i ({load_take && load_erase, release_q_in}),
      .pop_valid_o (release_valid_o),
      .pop_ready_i (release_pop_i),
      .pop_data_o  ({release_rebuild_o, release_sb_o}),
      .count_o     (release_count)
  );

  // Open sequence and stream
  logic        open_wr;
  sb_id_t      open_wr_sb;
  open_entry_t open_wdata;
  open_entry_t open_rdata;

  assign open_wr    = open_valid_i || load_take;
  assign open_wr_sb = load_take ? load_i.sb : open_sb_i;
  assign open_wdata = load_take ? open_entry_t'{stream: load_i.stream, seq: load_i.open_seq} :
                                     open_entry_t'{stream: open_stream_i, seq: open_seq_i};

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width($bits(open_entry_t))
  ) u_open_ram (
      .clk_i    (clk_i),
      .rd_req_i (dump_valid_i),
      .rd_addr_i(dump_sb_i),
      .rd_data_o(open_rdata),
      .wr_req_i (open_wr),
      .wr_addr_i(open_wr_sb),
      .wr_data_i(open_wdata)
  );

  // Close sequence
  logic   close_wr;
  sb_id_t close_wr_sb;
  seq_t   close_wdata;
  seq_t   close_rdata;

  assign close_wr    = close_valid_i || load_take;
  assign close_wr_sb = load_take ? load_i.sb : close_i.sb;
  assign close_wdata = load_take ? load_i.close_seq : close_i.seq;

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(SeqWidth)
  ) u_close_ram (
      .clk_i    (clk_i),
      .rd_req_i (dump_valid_i),
      .rd_addr_i(dump_sb_i),
      .rd_data_o(close_rdata),
      .wr_req_i (close_wr),
      .wr_addr_i(close_wr_sb),
      .wr_data_i(close_wdata)
  );

  // State and erase-count mirrors
  logic [$bits(sb_state_e)-1:0] state_rdata;
  erase_count_t count_rdata;

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width($bits(sb_state_e))
  ) u_state_ram (
      .clk_i    (clk_i),
      .rd_req_i (dump_valid_i),
      .rd_addr_i(dump_sb_i),
      .rd_data_o(state_rdata),
      .wr_req_i (state_wr_i),
      .wr_addr_i(state_sb_i),
      .wr_data_i(state_i)
  );

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(EraseCountWidth)
  ) u_count_ram (
      .clk_i    (clk_i),
      .rd_req_i (dump_valid_i),
      .rd_addr_i(dump_sb_i),
      .rd_data_o(count_rdata),
      .wr_req_i (count_wr_i),
      .wr_addr_i(count_sb_i),
      .wr_data_i(count_i)
  );

  // Dump answer
  logic      read_q;
  sb_id_t    read_sb_q;
  logic      in_geometry_q;
  sb_state_e read_state;
  logic      has_open;
  logic      has_close;
  logic      pend_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q           <= 1'b0;
      dump_rsp_valid_o <= 1'b0;
    end else begin
      read_q           <= dump_valid_i;
      dump_rsp_valid_o <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_valid_i) begin
      read_sb_q     <= dump_sb_i;
      in_geometry_q <= (BlockWidth + 1)'(dump_sb_i) < cfg_i.blocks_per_plane;
    end
  end

  // Superblocks outside the geometry have never been written, so they read as retired
  always_comb begin
    pend_hit = 1'b0;
    for (int k = 0; k < PendSlots; k++) begin
      if (pend_valid_q[k] && pend_sb_q[k] == read_sb_q) pend_hit = 1'b1;
    end
  end

  assign read_state = !in_geometry_q ? SbRetired : pend_hit ? SbErasing : sb_state_e'(state_rdata);
  assign has_open   = read_state inside {SbOpen, SbClosed, SbVictim, SbErasing};
  assign has_close  = read_state inside {SbClosed, SbVictim, SbErasing};

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      dump_rsp_o.sb          <= read_sb_q;
      dump_rsp_o.state       <= read_state;
      dump_rsp_o.stream      <= has_open ? open_rdata.stream : StreamHost;
      dump_rsp_o.erase_count <= in_geometry_q ? count_rdata : '0;
      dump_rsp_o.open_seq    <= has_open ? open_rdata.seq : '0;
      dump_rsp_o.close_seq   <= has_close ? close_rdata : '0;
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i, close_i.stream, load_i.erase_count, release_count};

  // Checks
  `HSW_ASSERT(LoadNotWithOpen, load_take |-> !open_valid_i)
  `HSW_ASSERT(LoadNotWithClose, load_take |-> !close_valid_i)
  `HSW_ASSERT(ReleaseQueueNoOverflow, release_q_push |-> release_q_ready)
  `HSW_ASSERT(ReleasePendingRoom, release_q_push |-> pend_room)
  `HSW_ASSERT_KNOWN(DumpValidKnown, dump_valid_i)
  `HSW_ASSERT_KNOWN(LoadValidKnown, load_valid_i)

endmodule
