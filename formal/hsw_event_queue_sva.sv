// Count events after the room flag falls at the ports of hsw_victim_select, as in the event proof
module hsw_event_queue_sva
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic format_i,
    input logic cnt_evt_valid_i,
    input logic cnt_evt_room_o
);

  `include "hsw_assert.svh"

  localparam int unsigned EventLatency = 4;
  localparam int unsigned TallyWidth = 8;

  typedef logic [TallyWidth-1:0] tally_t;

  tally_t late_events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_events_q <= '0;
    end else if (cnt_evt_room_o) begin
      late_events_q <= '0;
    end else if (cnt_evt_valid_i && late_events_q != '1) begin
      late_events_q <= late_events_q + 1'b1;
    end
  end

  // Proof assumption
  `HSW_ASSERT(EnvNoEventAtFormat, cnt_evt_valid_i |-> !format_i)

  // Property
  `HSW_ASSERT(EventsAfterRoomFall, cnt_evt_valid_i && !cnt_evt_room_o |-> late_events_q < tally_t'(EventLatency))

endmodule
