// Erase counts and returns to the free pool
//
// The erase barrier raises a superblock's erase count before its erase is issued, when it journals the erase, and a
// rebuild load for erase raises it as it writes it. A finished erase job therefore reads its count and keeps it
// (format starts from zero), and goes back to the pool once the state table takes its free write. Anchor
// superblocks are written back as reserved and stay out of the pool, and so does a superblock whose erase left it no
// good block, written as retired. A grant reads its count from the same RAM and goes first, then a finished job,
// then the barrier.
module hsw_sb_return
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Grant count read
    input  logic         grant_take_i,
    input  sb_id_t       grant_sb_i,
    output erase_count_t grant_count_o,
    output logic         grant_count_busy_o,

    // Count raised by the erase barrier: read, then written one higher
    input  logic         raise_rd_valid_i,
    output logic         raise_rd_ready_o,
    input  sb_id_t       raise_sb_i,
    output erase_count_t raise_count_o,
    input  logic         raise_wr_valid_i,
    output logic         raise_wr_ready_o,

    // Finished erase jobs
    input  logic   done_valid_i,
    output logic   done_ready_o,
    input  sb_id_t done_sb_i,
    input  logic   done_victim_i,
    input  logic   done_dead_i,

    // Rebuild loads
    input logic         load_valid_i,
    input logic         load_free_i,
    input logic         load_erase_i,
    input sb_id_t       load_sb_i,
    input erase_count_t load_count_i,

    // State table and free pool
    output logic         free_req_o,
    output sb_id_t       free_sb_o,
    output sb_state_e    free_state_o,
    output logic         free_anchor_o,
    input  logic         free_ack_i,
    input  logic         pool_ready_i,
    output logic         pool_push_valid_o,
    output sb_id_t       pool_push_sb_o,
    output erase_count_t pool_push_count_o,

    // Erase-count writes for the table copies, and the return events
    output logic         count_wr_o,
    output sb_id_t       count_sb_o,
    output erase_count_t count_o,
    output logic         return_o,
    output logic         return_victim_o,
    output erase_evt_t   erase_evt_o,
    output logic         erase_dead_o,
    output logic         idle_o
);

  `include "hsw_assert.svh"

  localparam int unsigned AnchorSbs = 2;

  logic         count_rd;
  sb_id_t       count_rd_sb;
  erase_count_t count_rdata;
  logic         count_wr;

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(EraseCountWidth)
  ) u_count_ram (
      .clk_i    (clk_i),
      .rd_req_i (count_rd),
      .rd_addr_i(count_rd_sb),
      .rd_data_o(count_rdata),
      .wr_req_i (count_wr),
      .wr_addr_i(count_sb_o),
      .wr_data_i(count_o)
  );

  logic         grant_count_pend_q;
  logic         grant_count_rd_q;
  logic         return_read_q;
  sb_id_t       return_read_sb_q;
  logic         return_read_victim_q;
  logic         return_read_dead_q;
  logic         return_dead_q;
  logic         return_valid_q;
  sb_id_t       return_sb_q;
  logic         return_victim_q;
  erase_count_t return_count_q;
  logic         done_take;
  logic         return_fire;
  logic         raise_rd_q;
  erase_count_t raise_count_q;
  erase_count_t load_raised;

  // The wear unit adds a superblock loaded for erase at its loaded count, and its erase moves it up one
  assign load_raised = (load_erase_i && (load_count_i != '1)) ? load_count_i + 1'b1 : load_count_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raise_rd_q <= 1'b0;
    end else begin
      raise_rd_q <= raise_rd_valid_i && raise_rd_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (raise_rd_q) raise_count_q <= (count_rdata == '1) ? count_rdata : count_rdata + 1'b1;
  end

  // The grant reads its erase count first; the DRAM row read it waits for takes longer
  assign done_ready_o = !return_read_q && !return_valid_q && !grant_count_pend_q;
  assign done_take = done_valid_i && done_ready_o;
  assign raise_rd_ready_o = !grant_count_pend_q && !done_take;
  assign count_rd = grant_count_pend_q || done_take || raise_rd_valid_i;
  assign count_rd_sb = grant_count_pend_q ? grant_sb_i : done_take ? done_sb_i : raise_sb_i;

  // The raised count is held from the second cycle after the read until the next raise read
  assign raise_count_o = raise_count_q;

  // A raise is written in a cycle with no return write and no load
  assign raise_wr_ready_o = !return_valid_q && !load_valid_i;
  assign free_req_o = return_valid_q && pool_ready_i;
  assign free_sb_o = return_sb_q;
  assign return_fire = free_ack_i;
  assign free_anchor_o = return_sb_q < sb_id_t'(AnchorSbs);
  assign free_state_o = free_anchor_o ? SbReserved : return_dead_q ? SbRetired : SbFree;
  assign pool_push_valid_o = (return_valid_q && free_ack_i && !free_anchor_o && !return_dead_q) ||
                             (load_valid_i && load_free_i);
  assign pool_push_sb_o = load_valid_i ? load_sb_i : return_sb_q;
  assign pool_push_count_o = load_valid_i ? load_count_i : return_count_q;
  assign count_wr = return_fire || load_valid_i || (raise_wr_valid_i && raise_wr_ready_o);
  assign count_wr_o = count_wr;
  assign count_sb_o = load_valid_i ? load_sb_i : return_valid_q ? return_sb_q : raise_sb_i;
  assign count_o = load_valid_i ? load_raised : return_valid_q ? return_count_q : raise_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_count_pend_q <= 1'b0;
      grant_count_rd_q   <= 1'b0;
    end else begin
      grant_count_pend_q <= grant_take_i;
      grant_count_rd_q   <= grant_count_pend_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_count_rd_q) grant_count_o <= count_rdata;
  end

  assign grant_count_busy_o = grant_count_pend_q || grant_count_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_read_q   <= 1'b0;
      return_valid_q  <= 1'b0;
      return_victim_q <= 1'b0;
    end else begin
      return_read_q <= done_take;
      if (return_read_q) begin
        return_valid_q  <= 1'b1;
        return_victim_q <= return_read_victim_q;
      end else if (return_fire) begin
        return_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_take) begin
      return_read_sb_q     <= done_sb_i;
      return_read_victim_q <= done_victim_i;
      return_read_dead_q   <= done_dead_i;
    end
    if (return_read_q) begin
      return_sb_q   <= return_read_sb_q;
      return_dead_q <= return_read_dead_q;
      return_count_q <= return_read_victim_q ? count_rdata : '0;
    end
  end

  // Return events, also for wear leveling and refresh
  assign return_o        = return_fire;
  assign return_victim_o = return_victim_q;
  assign erase_evt_o     = '{sb: return_sb_q, count: WearCountWidth'(return_count_q)};
  assign erase_dead_o    = return_dead_q;
  assign idle_o          = !return_read_q && !return_valid_q;

  // Checks
  `HSW_ASSERT(LoadNotWithReturn, load_valid_i |-> !return_fire)
  `HSW_ASSERT(FreeAckRequested, free_ack_i |-> free_req_o)
  `HSW_ASSERT(RaiseNotWithReturn, raise_wr_valid_i && raise_wr_ready_o |-> !return_fire && !load_valid_i)

endmodule
