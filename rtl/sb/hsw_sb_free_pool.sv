// Free superblock pool in erase-count buckets
//
// Bucket 0 holds erase count 0 and bucket k holds counts in [2^(k-1), 2^k), the last one everything above. Each
// bucket is a singly linked list through a next-pointer RAM with head and tail in flops, and a pop takes the head
// of the lowest non-empty bucket. A pop that leaves its bucket non-empty waits a cycle for the next pointer, and a
// push waits while a pop is taken. The lowest bucket and its head are registered for timing, so a pop is offered
// only once the pool has been still for two cycles. Grants are far apart, so this costs no throughput.
module hsw_sb_free_pool
  import hsw_pkg::*;
#(
    parameter int unsigned PoolCountWidth = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         push_valid_i,
    output logic                         push_ready_o,
    input  sb_id_t                       push_sb_i,
    input  logic   [PoolCountWidth-1:0] push_count_i,
    output logic                         pop_ready_o,
    input  logic                         pop_i,
    output sb_id_t                       pop_sb_o,
    output logic   [ FreeCountWidth-1:0] count_o,
    // Lowest count since the last format, which restarts it while it runs
    input  logic                         min_restart_i,
    output logic   [ FreeCountWidth-1:0] min_o
);

  `include "hsw_assert.svh"

  localparam int unsigned NumBuckets = 16;
  localparam int unsigned BucketWidth = $clog2(NumBuckets);

  typedef logic [BucketWidth-1:0] bucket_t;

  function automatic bucket_t bucket_of(logic [PoolCountWidth-1:0] count);
    bucket_t bucket;
    bucket = '0;
    for (int i = 0; i < PoolCountWidth; i++) begin
      if (count[i]) bucket = (i + 1 >= NumBuckets) ? bucket_t'(NumBuckets - 1) : bucket_t'(i + 1);
    end
    return bucket;
  endfunction

  sb_id_t [NumBuckets-1:0] head_q;
  sb_id_t [NumBuckets-1:0] tail_q;
  logic [NumBuckets-1:0] nonempty_q;
  logic [FreeCountWidth-1:0] count_q;
  logic wait_q;
  bucket_t wait_bucket_q;
  bucket_t lowest;
  bucket_t push_bucket;
  logic push;
  logic pop;
  logic pop_last;
  sb_id_t next_rdata;
  bucket_t lowest_q;
  sb_id_t lowest_head_q;
  logic lowest_last_q;
  logic [1:0] settle_q;

  always_comb begin
    lowest = '0;
    for (int b = NumBuckets - 1; b >= 0; b--) begin
      if (nonempty_q[b]) lowest = bucket_t'(b);
    end
  end

  // Front of the pool, one stage per cycle
  always_ff @(posedge clk_i) begin
    lowest_q      <= lowest;
    lowest_head_q <= head_q[lowest_q];
    lowest_last_q <= head_q[lowest_q] == tail_q[lowest_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= 2'd2;
    end else if (push || pop || wait_q || clear_i) begin
      settle_q <= 2'd2;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign push_bucket = bucket_of(push_count_i);
  assign pop_ready_o = (nonempty_q != '0) && !wait_q && (settle_q == '0) && !clear_i;
  assign pop_sb_o = lowest_head_q;
  assign pop = pop_i && pop_ready_o;
  assign pop_last = lowest_last_q;
  assign push_ready_o = !pop_i && !clear_i;
  assign push = push_valid_i && push_ready_o;
  assign count_o = count_q;

  // Low-water mark
  logic [FreeCountWidth-1:0] min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_q <= '0;
    end else if (min_restart_i || (count_q < min_q)) begin
      min_q <= count_q;
    end
  end

  assign min_o = min_q;

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(SbIdWidth)
  ) u_next_ram (
      .clk_i    (clk_i),
      .rd_req_i (pop),
      .rd_addr_i(lowest_head_q),
      .rd_data_o(next_rdata),
      .wr_req_i (push && nonempty_q[push_bucket]),
      .wr_addr_i(tail_q[push_bucket]),
      .wr_data_i(push_sb_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      nonempty_q    <= '0;
      count_q       <= '0;
      wait_q        <= 1'b0;
      wait_bucket_q <= '0;
    end else if (clear_i) begin
      nonempty_q <= '0;
      count_q    <= '0;
      wait_q     <= 1'b0;
    end else begin
      wait_q <= pop && !pop_last;
      if (pop) begin
        wait_bucket_q <= lowest_q;
        if (pop_last) nonempty_q[lowest_q] <= 1'b0;
      end
      if (wait_q) head_q[wait_bucket_q] <= next_rdata;
      if (push) begin
        tail_q[push_bucket] <= push_sb_i;
        if (!nonempty_q[push_bucket]) begin
          head_q[push_bucket]     <= push_sb_i;
          nonempty_q[push_bucket] <= 1'b1;
        end
      end
      count_q <= count_q + FreeCountWidth'(push) - FreeCountWidth'(pop);
    end
  end

  // Checks
  `HSW_ASSERT(PopOnlyWhenReady, pop_i |-> pop_ready_o)
  `HSW_ASSERT(FrontSettled, pop |-> (lowest_q == lowest) && (lowest_head_q == head_q[lowest]) &&
                                    (lowest_last_q == (head_q[lowest] == tail_q[lowest])))
  `HSW_ASSERT(NoPushAndPop, !(push && pop))
  `HSW_ASSERT(CountMatchesBuckets, (count_q == '0) == (nonempty_q == '0))
  `HSW_ASSERT(CountInRange, count_q <= FreeCountWidth'(NumSuperblocks))
  `HSW_ASSERT_KNOWN(PushValidKnown, push_valid_i)
  `HSW_ASSERT_KNOWN(PopKnown, pop_i)

endmodule
