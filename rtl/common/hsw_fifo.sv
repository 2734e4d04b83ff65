// Synchronous valid/ready FIFO
//
// Up to 4,096 bits the entries sit in flops and the head is read straight from the array. Larger FIFOs keep their
// entries in a 1R1W RAM and prefetch the head into a two-entry output buffer, so pop_data_o is always a flop output.
// A push into an empty RAM FIFO bypasses the RAM, which gives both kinds the same one-cycle fall-through. Behind a
// full output buffer, pop_valid_o of the RAM form can trail count_o by up to two cycles. clear_i empties the FIFO,
// and no push or pop is accepted in that cycle.
module hsw_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned CountWidth = PtrWidth + 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  logic [     Width-1:0] push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [     Width-1:0] pop_data_o,
    output logic [CountWidth-1:0] count_o
);

  `include "hsw_assert.svh"

  localparam int unsigned FlopBits = 4096;
  localparam bit UseRam = (Width * Depth) > FlopBits;

  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : g_bad_depth
    $fatal(1, "hsw_fifo: Depth must be a power of two and at least 2");
  end

  logic push;
  logic pop;
  logic [CountWidth-1:0] count_q;

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign count_o = count_q;

  // Occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (push && !pop) begin
      count_q <= count_q + 1'b1;
    end else if (pop && !push) begin
      count_q <= count_q - 1'b1;
    end
  end

  assign push_ready_o = !clear_i && (count_q != CountWidth'(Depth));

  if (!UseRam) begin : g_flops

    logic [Depth-1:0][Width-1:0] storage_q;
    logic [PtrWidth-1:0] write_ptr_q;
    logic [PtrWidth-1:0] read_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else if (clear_i) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else begin
        if (push) write_ptr_q <= write_ptr_q + 1'b1;
        if (pop) read_ptr_q <= read_ptr_q + 1'b1;
      end
    end

    // Entries are data only and are not reset
    always_ff @(posedge clk_i) begin
      if (push) storage_q[write_ptr_q] <= push_data_i;
    end

    assign pop_valid_o = !clear_i && (count_q != '0);
    assign pop_data_o  = storage_q[read_ptr_q];

  end else begin : g_ram

    localparam int unsigned BufferDepth = 2;

    logic [PtrWidth-1:0] write_ptr_q;
    logic [PtrWidth-1:0] read_ptr_q;
    logic [CountWidth-1:0] ram_count_q;
    logic read_pending_q;
    logic [BufferDepth-1:0][Width-1:0] buffer_q;
    logic [1:0] buffer_count_q;
    logic [Width-1:0] ram_rdata;
    logic ram_read;
    logic ram_write;
    logic bypass;
    logic [1:0] buffer_free;
    logic [1:0] buffer_slot;

    // Output buffer room after this cycle's pop, less the read already on its way
    assign buffer_free = 2'(BufferDepth) - buffer_count_q - 2'(read_pending_q) + 2'(pop);

    assign bypass = push && (ram_count_q == '0) && !read_pending_q && (buffer_free != '0);
    assign ram_write = push && !bypass;
    assign ram_read = (ram_count_q != '0) && (buffer_free != '0);

    hsw_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_req_i (ram_read),
        .rd_addr_i(read_ptr_q),
        .rd_data_o(ram_rdata),
        .wr_req_i (ram_write),
        .wr_addr_i(write_ptr_q),
        .wr_data_i(push_data_i)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q    <= '0;
        read_ptr_q     <= '0;
        ram_count_q    <= '0;
        read_pending_q <= 1'b0;
        buffer_count_q <= '0;
      end else if (clear_i) begin
        write_ptr_q    <= '0;
        read_ptr_q     <= '0;
        ram_count_q    <= '0;
        read_pending_q <= 1'b0;
        buffer_count_q <= '0;
      end else begin
        if (ram_write) write_ptr_q <= write_ptr_q + 1'b1;
        if (ram_read) read_ptr_q <= read_ptr_q + 1'b1;
        if (ram_write && !ram_read) begin
          ram_count_q <= ram_count_q + 1'b1;
        end else if (ram_read && !ram_write) begin
          ram_count_q <= ram_count_q - 1'b1;
        end
        read_pending_q <= ram_read;
        buffer_count_q <= buffer_count_q + 2'(read_pending_q || bypass) - 2'(pop);
      end
    end

    // Output buffer, head in entry 0
    assign buffer_slot = buffer_count_q - 2'(pop);

    always_ff @(posedge clk_i) begin
      if (pop) buffer_q[0] <= buffer_q[1];
      if (read_pending_q || bypass) begin
        buffer_q[buffer_slot[0]] <= read_pending_q ? ram_rdata : push_data_i;
      end
    end

    assign pop_valid_o = !clear_i && (buffer_count_q != '0);
    assign pop_data_o  = buffer_q[0];

    `HSW_ASSERT(BufferNoOverflow, buffer_count_q <= 2'(BufferDepth))
    `HSW_ASSERT(BypassOnlyWhenIdle, bypass |-> !ram_read)
    `HSW_ASSERT(BufferSlotInRange, (read_pending_q || bypass) |-> buffer_slot < 2'(BufferDepth))
  end

  // Protocol and occupancy checks
  `HSW_ASSERT(CountInRange, count_q <= CountWidth'(Depth))
  `HSW_ASSERT(NoOverflow, push |-> count_q < CountWidth'(Depth))
  `HSW_ASSERT(NoUnderflow, pop |-> count_q != '0)
  `HSW_ASSERT(PopValidOnlyWhenFilled, pop_valid_o |-> count_q != '0)
  `HSW_ASSERT_KNOWN(PushValidKnown, push_valid_i)
  `HSW_ASSERT_KNOWN(PopReadyKnown, pop_ready_i)
  `HSW_ASSERT_KNOWN(PopValidKnown, pop_valid_o)
  `HSW_ASSERT(PushHandshake,
              push_valid_i && !push_ready_o && !clear_i |=> clear_i || (push_valid_i && $stable
              (push_data_i)))
  `HSW_ASSERT(PopHandshake,
              pop_valid_o && !pop_ready_i && !clear_i |=> clear_i || (pop_valid_o && $stable
              (pop_data_o)))

endmodule
