// Host-read pool of the flash scheduler
//
// Holds up to 64 host reads outside the op table, on one linked list per die in arrival order. Each channel pops at
// most one read per cycle from one of its own dies and gets the entry in the following cycle. A slot is freed at pop,
// which is safe because a slot refilled in the next cycle is written only at the end of that cycle.
module hsw_sched_read_pool
  import hsw_pkg::*;
  import hsw_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic           push_valid_i,
    output logic           push_ready_o,
    input  host_read_req_t push_i,

    output logic [NumDies-1:0] pending_o,
    output logic [NumDies-1:0] pushed_o,   // read taken into this die's list in this cycle

    input  logic             [NumChannels-1:0]                pop_valid_i,
    input  logic             [NumChannels-1:0][SlotWidth-1:0] pop_slot_i,
    output host_read_entry_t [NumChannels-1:0]                entry_o
);

  `include "hsw_assert.svh"

  logic [HostReadSlots-1:0] used_q;
  host_read_entry_t [HostReadSlots-1:0] entry_q;
  logic [HostReadSlots-1:0][HostReadIdWidth-1:0] next_q;
  logic [NumDies-1:0][HostReadIdWidth-1:0] head_q;
  logic [NumDies-1:0][HostReadIdWidth-1:0] tail_q;
  logic [NumDies-1:0] nonempty_q;
  logic [NumChannels-1:0][HostReadIdWidth-1:0] popped_q;

  logic push;
  logic [HostReadIdWidth-1:0] alloc;
  ppa_fields_t push_ppa;
  die_t push_die;

  assign push_ready_o = !(&used_q);
  assign push = push_valid_i && push_ready_o;
  assign push_ppa = ppa_fields_t'(push_i.ppa);
  assign push_die = push_ppa.die;

  // Lowest free slot
  always_comb begin
    alloc = '0;
    for (int i = HostReadSlots - 1; i >= 0; i--) begin
      if (!used_q[i]) alloc = HostReadIdWidth'(i);
    end
  end

  // Head of the die each channel pops, and its successor
  logic [NumChannels-1:0][HostReadIdWidth-1:0] pop_head;
  logic [NumChannels-1:0][HostReadIdWidth-1:0] pop_next;

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel_pop
    assign pop_head[c] = head_q[{pop_slot_i[c], ChannelWidth'(c)}];
    assign pop_next[c] = next_q[pop_head[c]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        popped_q[c] <= '0;
      end else if (pop_valid_i[c]) begin
        popped_q[c] <= pop_head[c];
      end
    end

    assign entry_o[c] = entry_q[popped_q[c]];

    `HSW_ASSERT(PopOnlyPending, pop_valid_i[c] |-> nonempty_q[{pop_slot_i[c], ChannelWidth'(c)}])
  end

  // Per-die lists
  for (genvar d = 0; d < NumDies; d++) begin : g_die
    localparam int unsigned Channel = d % NumChannels;
    localparam int unsigned Slot = d / NumChannels;

    logic push_here;
    logic pop_here;
    logic single;

    assign push_here = push && (push_die == DieWidth'(d));
    assign pop_here = pop_valid_i[Channel] && (pop_slot_i[Channel] == SlotWidth'(Slot));
    assign single = head_q[d] == tail_q[d];

    // Die of the read taken in this cycle, one-hot
    assign pushed_o[d] = push_here;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[d]     <= '0;
        tail_q[d]     <= '0;
        nonempty_q[d] <= 1'b0;
      end else if (pop_here) begin
        if (single) begin
          if (push_here) begin
            head_q[d] <= alloc;
            tail_q[d] <= alloc;
          end else begin
            nonempty_q[d] <= 1'b0;
          end
        end else begin
          head_q[d] <= pop_next[Channel];
          if (push_here) tail_q[d] <= alloc;
        end
      end else if (push_here) begin
        tail_q[d] <= alloc;
        if (!nonempty_q[d]) begin
          head_q[d]     <= alloc;
          nonempty_q[d] <= 1'b1;
        end
      end
    end
  end

  assign pending_o = nonempty_q;

  // Slot state
  logic [HostReadSlots-1:0] freed;

  always_comb begin
    freed = '0;
    for (int c = 0; c < NumChannels; c++) begin
      if (pop_valid_i[c]) freed[pop_head[c]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= (used_q & ~freed) | (push ? (HostReadSlots'(1) << alloc) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[alloc] <= '{
          block: push_ppa.block,
          page: push_ppa.page,
          plane: push_ppa.plane,
          unit: push_ppa.unit,
          buf_handle: push_i.buf_handle,
          cmd_id: push_i.cmd_id
      };
      if (nonempty_q[push_die]) next_q[tail_q[push_die]] <= alloc;
    end
  end

  // Checks
  `HSW_ASSERT_HANDSHAKE(PushHandshake, push_valid_i, push_ready_o, push_i)
  `HSW_ASSERT_KNOWN(PushValidKnown, push_valid_i)
  `HSW_ASSERT_KNOWN(PopValidKnown, pop_valid_i)
  `HSW_ASSERT(FreedWereUsed, (freed & ~used_q) == '0)

endmodule
