// Read-disturb refresh
//
// We count the read operations that reach each superblock in a RAM, one read-modify-write per cycle, with host reads,
// GC reads and erases queued on their way in. An erase clears the count. The increment that brings a count to the
// threshold, and every 1,024th read after it, asks the victim selector to force that superblock.
module hsw_refresh
  import hsw_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  wear_cfg_t wear_cfg_i,
    input  logic      host_read_valid_i,
    input  sb_id_t    host_read_sb_i,
    input  logic      gc_read_valid_i,
    input  sb_id_t    gc_read_sb_i,
    input  logic      erase_valid_i,
    input  sb_id_t    erase_sb_i,
    output logic      refresh_valid_o,
    input  logic      refresh_ready_i,
    output sb_id_t    refresh_sb_o
);

  `include "hsw_assert.svh"

  localparam int unsigned QueueDepth = 16;
  localparam int unsigned Sources = 3;
  localparam int unsigned RetryShift = 10;
  localparam int unsigned RequestDepth = 8;

  typedef logic [RefreshCountWidth-1:0] read_count_t;

  // Input queues: host reads, GC reads, erases
  logic   [Sources-1:0] push_valid;
  logic   [Sources-1:0] push_ready;
  sb_id_t [Sources-1:0] push_sb;
  logic   [Sources-1:0] pop_valid;
  logic   [Sources-1:0] pop;
  sb_id_t [Sources-1:0] pop_sb;

  assign push_valid = {erase_valid_i, gc_read_valid_i, host_read_valid_i};
  assign push_sb    = {erase_sb_i, gc_read_sb_i, host_read_sb_i};

  for (genvar q = 0; q < Sources; q++) begin : g_queue
    hsw_fifo #(
        .Width(SbIdWidth),
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (1'b0),
        .push_valid_i(push_valid[q]),
        .push_ready_o(push_ready[q]),
        .push_data_i (push_sb[q]),
        .pop_valid_o (pop_valid[q]),
        .pop_ready_i (pop[q]),
        .pop_data_o  (pop_sb[q]),
        .count_o     ()
    );
  end

  // Erases first, then host and GC reads in turn
  logic   turn_q;
  logic   issue;
  logic   issue_clear;
  sb_id_t issue_sb;

  always_comb begin
    pop = '0;
    if (pop_valid[2]) begin
      pop[2] = 1'b1;
    end else if (pop_valid[0] && (!pop_valid[1] || !turn_q)) begin
      pop[0] = 1'b1;
    end else if (pop_valid[1]) begin
      pop[1] = 1'b1;
    end
  end

  assign issue       = |pop;
  assign issue_clear = pop[2];
  assign issue_sb    = pop[2] ? pop_sb[2] : (pop[0] ? pop_sb[0] : pop_sb[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
    end else if (pop[0] || pop[1]) begin
      turn_q <= pop[0];
    end
  end

  // Count RAM, read in the issue cycle and written the cycle after
  logic count_rd;
  read_count_t count_rdata;
  logic count_wr;
  sb_id_t count_wr_sb;
  read_count_t count_wdata;

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(RefreshCountWidth)
  ) u_count_ram (
      .clk_i    (clk_i),
      .rd_req_i (count_rd),
      .rd_addr_i(issue_sb),
      .rd_data_o(count_rdata),
      .wr_req_i (count_wr),
      .wr_addr_i(count_wr_sb),
      .wr_data_i(count_wdata)
  );

  assign count_rd = issue && !issue_clear;

  logic upd_valid_q;
  logic upd_clear_q;
  sb_id_t upd_sb_q;
  logic last_valid_q;
  sb_id_t last_sb_q;
  read_count_t last_count_q;
  read_count_t base;
  read_count_t next_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q  <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      upd_valid_q  <= issue;
      last_valid_q <= upd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      upd_clear_q <= issue_clear;
      upd_sb_q    <= issue_sb;
    end
    if (upd_valid_q) begin
      last_sb_q    <= upd_sb_q;
      last_count_q <= count_wdata;
    end
  end

  // The RAM returns the old word when the previous cycle wrote the same address, so that write is forwarded
  assign base = (last_valid_q && (last_sb_q == upd_sb_q)) ? last_count_q : count_rdata;
  assign next_count = (base == '1) ? base : base + 1'b1;

  assign count_wr    = upd_valid_q;
  assign count_wr_sb = upd_sb_q;
  assign count_wdata = upd_clear_q ? '0 : next_count;

  // Refresh requests
  logic threshold_on;
  logic crossed;
  logic retry;
  logic request_push_ready;

  assign threshold_on = wear_cfg_i.refresh_reads != '0;
  assign crossed = next_count == wear_cfg_i.refresh_reads;
  assign retry = (next_count > wear_cfg_i.refresh_reads) && (next_count[RetryShift-1:0] == '0);

  logic request_push;

  assign request_push = upd_valid_q && !upd_clear_q && threshold_on && (crossed || retry);

  hsw_fifo #(
      .Width(SbIdWidth),
      .Depth(RequestDepth)
  ) u_requests (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(request_push && request_push_ready),
      .push_ready_o(request_push_ready),
      .push_data_i (upd_sb_q),
      .pop_valid_o (refresh_valid_o),
      .pop_ready_i (refresh_ready_i),
      .pop_data_o  (refresh_sb_o),
      .count_o     ()
  );

  logic unused_cfg;
  assign unused_cfg = ^{wear_cfg_i.wear_spread, wear_cfg_i.force_gap};

  // Checks. A full request queue drops a request, which the retry every 1,024 reads makes up for.
  for (genvar q = 0; q < Sources; q++) begin : g_checks
    `HSW_ASSERT(QueueNoOverflow, push_valid[q] |-> push_ready[q])
  end
  `HSW_ASSERT(OneIssuePerCycle, $onehot0(pop))
  `HSW_ASSERT_KNOWN(ReadValidKnown, {host_read_valid_i, gc_read_valid_i, erase_valid_i})
  `HSW_ASSERT_HANDSHAKE(RefreshHandshake, refresh_valid_o, refresh_ready_i, refresh_sb_o)

endmodule
