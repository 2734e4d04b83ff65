// Free superblock pool ordered by erase count
//
// The pool keeps one list per erase count over a window of 64 counts that starts at its base, the lowest count it
// holds. Lists are indexed by the low six bits of the count, so the window wraps, and a pop takes the head of the
// lowest non-empty list. Counts more than 63 above the base share the top list. Each list is singly linked through a
// next-pointer RAM with head and tail in flops. The front of the pool is registered over three stages, so a pop is
// offered only once the pool has been still for three cycles; grants are far apart, so this costs no throughput.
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

  localparam int unsigned NumLists = 64;
  localparam int unsigned ListWidth = $clog2(NumLists);

  typedef logic [ListWidth-1:0] list_t;
  typedef logic [PoolCountWidth-1:0] count_t;

  sb_id_t [NumLists-1:0] head_q;
  sb_id_t [NumLists-1:0] tail_q;
  logic [NumLists-1:0] nonempty_q;
  logic [FreeCountWidth-1:0] count_q;
  count_t base_q;
  logic wait_q;
  list_t wait_list_q;
  logic base_climb;
  list_t push_list;
  logic push;
  logic pop;
  sb_id_t next_rdata;

  // A count past the window joins its top list. A count below the base moves the base down to it, and so does the
  // first push into an empty pool, whatever base it left behind.
  count_t push_offset;

  assign push_offset = push_count_i - base_q;

  always_comb begin
    if ((count_q != '0) && (push_count_i >= base_q) && (push_offset >= count_t'(NumLists))) begin
      push_list = base_q[ListWidth-1:0] + list_t'(NumLists - 1);
    end else begin
      push_list = push_count_i[ListWidth-1:0];
    end
  end

  // Front of the pool: the non-empty lists rotated to the base, the lowest of them, then its head
  logic [NumLists-1:0] rotated_q;
  list_t rotated_base_q;
  list_t least_q;
  sb_id_t least_head_q;
  logic least_last_q;
  logic [1:0] settle_q;
  list_t least_offset;

  always_comb begin
    least_offset = '0;
    for (int i = NumLists - 1; i >= 0; i--) begin
      if (rotated_q[i]) least_offset = list_t'(i);
    end
  end

  logic [NumLists-1:0] rotated;

  always_comb begin
    for (int i = 0; i < NumLists; i++) rotated[i] = nonempty_q[list_t'(i)+base_q[ListWidth-1:0]];
  end

  always_ff @(posedge clk_i) begin
    rotated_q      <= rotated;
    rotated_base_q <= base_q[ListWidth-1:0];
    least_q        <= rotated_base_q + least_offset;
    least_head_q   <= head_q[least_q];
    least_last_q   <= head_q[least_q] == tail_q[least_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= 2'd3;
    end else if (push || pop || wait_q || clear_i) begin
      settle_q <= 2'd3;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign pop_ready_o = (nonempty_q != '0) && !wait_q && (settle_q == '0) && !clear_i;
  assign pop_sb_o = least_head_q;
  assign pop = pop_i && pop_ready_o;
  assign push_ready_o = !pop_i && !clear_i && !base_climb;
  assign push = push_valid_i && push_ready_o;
  assign count_o = count_q;

  // Low-water mark. It takes the next count at the same edge as the count register, because a mark taken from the
  // register itself lags by a cycle and reads one above the count right after a pop.
  logic [FreeCountWidth-1:0] count_d;
  logic [FreeCountWidth-1:0] min_q;

  assign count_d = clear_i ? '0 : count_q + FreeCountWidth'(push) - FreeCountWidth'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_q <= '0;
    end else if (min_restart_i || (count_d < min_q)) begin
      min_q <= count_d;
    end
  end

  assign min_o = min_q;

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(SbIdWidth)
  ) u_next_ram (
      .clk_i    (clk_i),
      .rd_req_i (pop),
      .rd_addr_i(least_head_q),
      .rd_data_o(next_rdata),
      .wr_req_i (push && nonempty_q[push_list]),
      .wr_addr_i(tail_q[push_list]),
      .wr_data_i(push_sb_i)
  );

  // Base. It climbs over empty lists to the lowest count held, and a push below it or into an empty pool sets it.
  // Pushes wait while it climbs, for up to 63 cycles. A push placed against a base still below the lowest count
  // would clamp a count that is in the window into the top list, or land in the list the base is about to pass.
  assign base_climb = (nonempty_q != '0) && !nonempty_q[base_q[ListWidth-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else if (clear_i) begin
      base_q <= '0;
    end else if (push && ((count_q == '0) || (push_count_i < base_q))) begin
      base_q <= push_count_i;
    end else if (base_climb) begin
      base_q <= base_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      tail_q      <= '0;
      nonempty_q  <= '0;
      count_q     <= '0;
      wait_q      <= 1'b0;
      wait_list_q <= '0;
    end else if (clear_i) begin
      nonempty_q <= '0;
      count_q    <= '0;
      wait_q     <= 1'b0;
    end else begin
      wait_q <= pop && !least_last_q;
      if (pop) begin
        wait_list_q <= least_q;
        if (least_last_q) nonempty_q[least_q] <= 1'b0;
      end
      if (wait_q) head_q[wait_list_q] <= next_rdata;
      if (push) begin
        tail_q[push_list] <= push_sb_i;
        if (!nonempty_q[push_list]) begin
          head_q[push_list]     <= push_sb_i;
          nonempty_q[push_list] <= 1'b1;
        end
      end
      count_q <= count_d;
    end
  end

  // Checks
  `HSW_ASSERT(PopOnlyWhenReady, pop_i |-> pop_ready_o)
  `HSW_ASSERT(FrontSettled, pop |-> (least_head_q == head_q[least_q]) && nonempty_q[least_q] &&
                                    (least_last_q == (head_q[least_q] == tail_q[least_q])))
  `HSW_ASSERT(NoPushAndPop, !(push && pop))
  `HSW_ASSERT(CountMatchesLists, (count_q == '0) == (nonempty_q == '0))
  `HSW_ASSERT(CountInRange, count_q <= FreeCountWidth'(NumSuperblocks))
  `HSW_ASSERT(MinNotAboveCount, min_q <= count_q)
  `HSW_ASSERT(BaseBelowLists, settle_q == '0 && !wait_q && (nonempty_q != '0) |-> least_q == base_q[ListWidth-1:0] ||
                                  base_climb)
  `HSW_ASSERT_KNOWN(PushValidKnown, push_valid_i)
  `HSW_ASSERT_KNOWN(PopKnown, pop_i)

endmodule
