// Presence of every checkpoint part unit during the rebuild load
//
// We keep one byte per part index in rebuild scratch. The bytes are zeroed before the parts walk, every unit that a
// data read brings in whole sets its own byte, and after the walk every byte is read back. One byte left at zero
// fails the load, however many units were read, so a duplicate can never stand in for a missing unit.
module hsw_rebuild_presence
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic             clear_i,
    input  logic             check_i,  // held until done
    input  logic [2:0][31:0] part_units_i,
    input  seq_t             c_i,
    input  logic [31:0]      generation_i,
    input  dram_addr_t       base_i,
    output logic             ready_o,
    output logic             done_o,
    output logic             ok_o,
    output logic             busy_o,

    // Data beats of the parts walk, registered by the caller
    input  logic        beat_valid_i,
    input  sysop_beat_t beat_i,
    output logic        beat_ready_o,

    // DRAM client port
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    output logic      dram_w_valid_o,
    input  logic      dram_w_ready_i,
    output axi_w_t    dram_w_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i,
    input  logic      dram_b_valid_i
);

  `include "hsw_assert.svh"

  localparam int unsigned ByteWidth = 34;
  localparam int unsigned WordWidth = ByteWidth - 5;
  localparam int unsigned Burst = 16;
  localparam int unsigned MarkDepth = 16;
  // Beats already granted when ready falls: scheduler output, caller's register, our own stage
  localparam int unsigned MarkSkid = 6;
  localparam int unsigned OutstandingWidth = 8;
  localparam int unsigned OutstandingMax = 120;

  typedef enum logic [2:0] {
    PrIdle,
    PrZero,
    PrMark,
    PrCheck,
    PrDone
  } presence_e;

  presence_e state_q;
  logic [ByteWidth-1:0] total_q;
  logic [WordWidth-1:0] words_q;
  logic [WordWidth-1:0] sent_q;
  logic [WordWidth-1:0] seen_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic missing_q;

  // Byte of each part's index 0. Both tables have an entry for the record (part 3), which has no presence bytes,
  // so that the part field of a spare always indexes inside them.
  logic [3:0][31:0] part_units;
  logic [3:0][ByteWidth-1:0] part_first;

  assign part_units = {32'd0, part_units_i};
  assign part_first[0] = '0;
  assign part_first[1] = ByteWidth'(part_units_i[0]);
  assign part_first[2] = ByteWidth'(part_units_i[0]) + ByteWidth'(part_units_i[1]);
  assign part_first[3] = '0;

  // ---------------------------------------------------------------------------
  // Marks: one byte write per unit read, 1 when it read OK and 0 when it did not
  //
  // A copy whose spare-only read was OK but whose data read failed has already left its bytes over the unit's place in
  // DRAM, which may hold the other copy. Its mark clears the byte, so the load fails rather than keep those bytes.

  typedef struct packed {
    logic                 ok;
    logic [ByteWidth-1:0] index;
  } mark_t;

  logic mark_unit;
  logic [1:0] mark_part;
  mark_t mark_new;
  logic mark_valid;
  logic mark_pop;
  mark_t mark_head;
  logic [$clog2(MarkDepth):0] mark_count;

  assign mark_part = beat_i.spare.flags[1:0];
  assign mark_unit = (state_q == PrMark) && beat_valid_i && !beat_i.header && (beat_i.tag == TagData) &&
                     ((beat_i.result == FopOk) || (beat_i.result == FopUncorrectable)) &&
                     (beat_i.spare.stype == SpareCheckpoint) &&
                     (beat_i.spare.seq == c_i) && (beat_i.spare.flags <= 3'(CkptPartBbt)) &&
                     (beat_i.spare.lba[LbaWidth-1:CkptIndexWidth] == generation_i[CkptGenWidth-1:0]) &&
                     (32'(beat_i.spare.lba[CkptIndexWidth-1:0]) < part_units[mark_part]);
  assign mark_new.ok    = beat_i.result == FopOk;
  assign mark_new.index = part_first[mark_part] + ByteWidth'(beat_i.spare.lba[CkptIndexWidth-1:0]);

  hsw_fifo #(
      .Width($bits(mark_t)),
      .Depth(MarkDepth)
  ) u_marks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(mark_unit),
      .push_ready_o(),
      .push_data_i (mark_new),
      .pop_valid_o (mark_valid),
      .pop_ready_i (mark_pop),
      .pop_data_o  (mark_head),
      .count_o     (mark_count)
  );

  assign beat_ready_o = 32'(mark_count) + MarkSkid <= MarkDepth;

  // ---------------------------------------------------------------------------
  // Requests: zero bursts, then marks, then check bursts

  typedef struct packed {
    logic       zero;
    logic       ok;
    logic [4:0] lane;
  } wdata_t;

  logic zero_issue;
  logic check_issue;
  logic room;
  logic w_push_ready;
  logic w_valid;
  wdata_t w_head;
  wdata_t w_push;
  logic [3:0] w_beat_q;
  logic req_fire;

  assign room        = outstanding_q < OutstandingWidth'(OutstandingMax);
  assign zero_issue  = (state_q == PrZero) && (sent_q < words_q) && w_push_ready && room;
  assign check_issue = (state_q == PrCheck) && (sent_q < words_q) && room;
  assign mark_pop    = (state_q == PrMark) && mark_valid && w_push_ready && room && dram_req_ready_i;

  always_comb begin
    dram_req_valid_o = zero_issue || check_issue || ((state_q == PrMark) && mark_valid && w_push_ready && room);
    dram_req_o       = '0;
    dram_req_o.write = state_q != PrCheck;
    if (state_q == PrMark) begin
      dram_req_o.addr = base_i + dram_addr_t'({mark_head.index[ByteWidth-1:5], 5'd0});
    end else begin
      dram_req_o.addr = base_i + (dram_addr_t'(sent_q) << 5);
      dram_req_o.len  = 8'(Burst - 1);
    end
  end

  assign req_fire      = dram_req_valid_o && dram_req_ready_i;
  assign w_push.zero   = state_q == PrZero;
  assign w_push.ok     = mark_head.ok;
  assign w_push.lane   = mark_head.index[4:0];

  hsw_fifo #(
      .Width($bits(wdata_t)),
      .Depth(4)
  ) u_w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(req_fire && dram_req_o.write),
      .push_ready_o(w_push_ready),
      .push_data_i (w_push),
      .pop_valid_o (w_valid),
      .pop_ready_i (w_valid && dram_w_ready_i && dram_w_o.last),
      .pop_data_o  (w_head),
      .count_o     ()
  );

  always_comb begin
    dram_w_o       = '0;
    dram_w_valid_o = w_valid;
    if (w_head.zero) begin
      dram_w_o.strb = '1;
      dram_w_o.last = w_beat_q == 4'(Burst - 1);
    end else begin
      for (int b = 0; b < AxiStrbWidth; b++) dram_w_o.data[8*b+:8] = {7'd0, w_head.ok};
      dram_w_o.strb = AxiStrbWidth'(1) << w_head.lane;
      dram_w_o.last = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Check: every byte below the total must read 1

  logic [AxiStrbWidth-1:0] lane_bad;
  logic [ByteWidth-1:0] word_first;

  assign word_first = {seen_q, 5'd0};

  always_comb begin
    for (int b = 0; b < AxiStrbWidth; b++) begin
      lane_bad[b] = (word_first + ByteWidth'(b) < total_q) && (dram_r_i.data[8*b+:8] != 8'h01);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PrIdle;
      total_q       <= '0;
      words_q       <= '0;
      sent_q        <= '0;
      seen_q        <= '0;
      outstanding_q <= '0;
      missing_q     <= 1'b0;
      w_beat_q      <= '0;
    end else begin
      if (dram_w_valid_o && dram_w_ready_i) w_beat_q <= dram_w_o.last ? '0 : w_beat_q + 1'b1;
      outstanding_q <= outstanding_q + OutstandingWidth'(req_fire && dram_req_o.write) -
                       OutstandingWidth'(dram_b_valid_i);
      if ((zero_issue || check_issue) && dram_req_ready_i) sent_q <= sent_q + WordWidth'(Burst);

      unique case (state_q)
        PrIdle: begin
          if (clear_i) begin
            total_q   <= part_first[2] + ByteWidth'(part_units_i[2]);
            words_q   <= WordWidth'((part_first[2] + ByteWidth'(part_units_i[2]) + 34'd31) >> 5);
            sent_q    <= '0;
            missing_q <= 1'b0;
            state_q   <= PrZero;
          end
        end

        PrZero: begin
          if ((sent_q >= words_q) && (outstanding_q == '0) && !w_valid) state_q <= PrMark;
        end

        // The check waits for the last mark to be written
        PrMark: begin
          if (check_i && !mark_valid && !w_valid && (outstanding_q == '0)) begin
            sent_q  <= '0;
            seen_q  <= '0;
            state_q <= PrCheck;
          end
        end

        PrCheck: begin
          if (dram_r_valid_i) begin
            seen_q <= seen_q + 1'b1;
            if (lane_bad != '0) missing_q <= 1'b1;
          end
          if ((sent_q >= words_q) && (seen_q + WordWidth'(dram_r_valid_i) >= sent_q)) state_q <= PrDone;
        end

        PrDone: state_q <= PrIdle;

        default: state_q <= PrIdle;
      endcase
    end
  end

  assign ready_o = state_q == PrMark;
  assign done_o  = state_q == PrDone;
  assign ok_o    = !missing_q;
  assign busy_o  = state_q != PrIdle;

  logic unused_presence;
  assign unused_presence = ^{generation_i[31:CkptGenWidth], dram_r_i.id, dram_r_i.resp, dram_r_i.last, beat_i.plane_result, beat_i.unit,
                             beat_i.die, beat_i.last, beat_i.spare.stream, beat_i.spare.aux, mark_head.index[ByteWidth-1:5]};

  `HSW_ASSERT(MarksOnlyWhileMarking, mark_unit |-> (state_q == PrMark))
  `HSW_ASSERT(MarkPartNotRecord, mark_unit |-> (mark_part != 2'(CkptPartRecord)))
  `HSW_ASSERT(CheckNeedsQuietWrites, (state_q == PrCheck) |-> !w_valid)
  `HSW_ASSERT_HANDSHAKE(ReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)

endmodule
