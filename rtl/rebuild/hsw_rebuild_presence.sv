// Load and presence of every checkpoint part unit
//
// Each run of part units is read into its die's slot of rebuild scratch. A unit whose data read returns OK with the
// checkpoint's spare is copied from there to its place in DRAM, and once its writes are issued its presence byte is
// set. A copy whose data does not read OK therefore never reaches the place, in whatever order the two copies come.
// After the walk every byte is read back, and one byte left at zero fails the load.
module hsw_rebuild_presence
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic             clear_i,
    input  logic             check_i,  // held until done
    input  logic [2:0][31:0] part_units_i,
    input  dram_addr_t [2:0] part_base_i,
    input  seq_t             c_i,
    input  logic [31:0]      generation_i,
    input  dram_addr_t       base_i,
    input  dram_addr_t       slot_base_i,
    output logic             ready_o,
    output logic             done_o,
    output logic             ok_o,
    output logic             busy_o,

    // Data beats of the parts walk, registered by the caller
    input  logic        beat_valid_i,
    input  sysop_beat_t beat_i,
    output logic        beat_ready_o,

    // Dies whose slot still holds units to copy
    output logic [NumDies-1:0] slot_busy_o,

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
  localparam int unsigned JobDepth = 16;
  // Beats already granted when ready falls: scheduler output, caller's register, our own stage
  localparam int unsigned JobSkid = 6;
  localparam int unsigned OutstandingWidth = 8;
  localparam int unsigned OutstandingMax = 120;
  localparam int unsigned UnitShift = 12;
  localparam int unsigned ChunkShift = 9;
  localparam int unsigned Chunks = (1 << UnitShift) >> ChunkShift;
  localparam int unsigned ChunkWidth = $clog2(Chunks);
  localparam int unsigned BufferDepth = 128;
  localparam int unsigned BufferCountWidth = $clog2(BufferDepth) + 1;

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

  // Byte and DRAM place of each part's index 0. The tables have an entry for the record (part 3), which is never
  // copied, so that the part field of a spare always indexes inside them.
  logic [3:0][31:0] part_units;
  logic [3:0][ByteWidth-1:0] part_first;
  dram_addr_t [3:0] part_base;

  assign part_units    = {32'd0, part_units_i};
  assign part_first[0] = '0;
  assign part_first[1] = ByteWidth'(part_units_i[0]);
  assign part_first[2] = ByteWidth'(part_units_i[0]) + ByteWidth'(part_units_i[1]);
  assign part_first[3] = '0;
  assign part_base     = {dram_addr_t'(0), part_base_i};

  // ---------------------------------------------------------------------------
  // Jobs: one per unit of a data read that came back OK, and one that frees the die's slot at the read's last beat

  typedef struct packed {
    logic                      copy;
    logic                      release_slot;
    die_t                      die;
    logic [UnitIndexWidth-1:0] rank;
    logic [1:0]                part;
    logic [CkptIndexWidth-1:0] index;
    logic [ByteWidth-1:0]      mark;
  } job_t;

  // Unit k of a data read sits at slot + 4096 k. Beats of one op come back to back on their channel.
  logic [NumChannels-1:0][UnitIndexWidth-1:0] rank_q;
  logic [ChannelWidth-1:0] beat_channel;
  logic data_beat;
  logic unit_good;
  logic job_push;
  job_t job_new;

  assign beat_channel = beat_i.die[ChannelWidth-1:0];
  assign data_beat    = beat_valid_i && (beat_i.tag == TagData);
  assign unit_good    = !beat_i.header && (beat_i.result == FopOk) &&
                        (beat_i.spare.stype == SpareCheckpoint) &&
                        (beat_i.spare.seq == c_i) && (beat_i.spare.flags < 3'(CkptPartRecord)) &&
                        (beat_i.spare.lba[LbaWidth-1:CkptIndexWidth] == generation_i[CkptGenWidth-1:0]) &&
                        (32'(beat_i.spare.lba[CkptIndexWidth-1:0]) < part_units[beat_i.spare.flags[1:0]]);
  assign job_push     = (state_q == PrMark) && data_beat && !beat_i.header && (unit_good || beat_i.last);

  always_comb begin
    job_new              = '0;
    job_new.copy         = unit_good;
    job_new.release_slot = beat_i.last;
    job_new.die          = beat_i.die;
    job_new.rank         = rank_q[beat_channel];
    if (unit_good) begin
      job_new.part  = beat_i.spare.flags[1:0];
      job_new.index = beat_i.spare.lba[CkptIndexWidth-1:0];
      job_new.mark  = part_first[beat_i.spare.flags[1:0]] + ByteWidth'(beat_i.spare.lba[CkptIndexWidth-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q <= '0;
    end else if (data_beat) begin
      rank_q[beat_channel] <= beat_i.header ? '0 : rank_q[beat_channel] + 1'b1;
    end
  end

  logic job_valid;
  logic job_pop;
  job_t job_head;
  logic [$clog2(JobDepth):0] job_count;

  hsw_fifo #(
      .Width($bits(job_t)),
      .Depth(JobDepth)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(job_push),
      .push_ready_o(),
      .push_data_i (job_new),
      .pop_valid_o (job_valid),
      .pop_ready_i (job_pop),
      .pop_data_o  (job_head),
      .count_o     (job_count)
  );

  assign beat_ready_o = 32'(job_count) + JobSkid <= JobDepth;

  // ---------------------------------------------------------------------------
  // Copy: the read side issues a job's chunk reads as buffer room allows and hands the job to the write side with its
  // first read. The write side writes each chunk once its words are in the buffer and then sets the unit's byte.

  logic [ChunkWidth-1:0] read_chunk_q;
  logic [ChunkWidth-1:0] write_chunk_q;
  logic [BufferCountWidth-1:0] claimed_q;
  logic [BufferCountWidth-1:0] arrived_q;
  logic pend_valid;
  logic pend_push_ready;
  logic pend_push;
  logic pend_pop;
  job_t pend_head;
  logic read_issue;
  logic write_issue;
  logic mark_issue;
  logic pass_issue;
  logic copy_word;
  logic buffer_valid;
  logic [AxiDataWidth-1:0] buffer_head;
  logic buffer_pop;
  logic room;
  logic w_push_ready;
  logic slot_clear;
  dram_addr_t read_addr;
  dram_addr_t write_addr;
  logic [ByteWidth-1:0] mark_index;
  logic done_chunks_q;

  assign room      = outstanding_q < OutstandingWidth'(OutstandingMax);
  assign copy_word = (state_q == PrMark) && dram_r_valid_i;

  assign read_addr  = slot_base_i + dram_addr_t'({job_head.die, job_head.rank, read_chunk_q, ChunkShift'(0)});
  assign write_addr = part_base[pend_head.part] + dram_addr_t'({pend_head.index, write_chunk_q, ChunkShift'(0)});
  assign mark_index = pend_head.mark;

  // Writes go ahead of reads, so the buffer always drains. A read shown and not taken keeps the port.
  logic read_lock_q;

  assign write_issue = (state_q == PrMark) && pend_valid && pend_head.copy && !done_chunks_q && !read_lock_q &&
                       (arrived_q >= BufferCountWidth'(Burst)) && w_push_ready && room;
  assign mark_issue  = (state_q == PrMark) && pend_valid && pend_head.copy && done_chunks_q && !read_lock_q &&
                       w_push_ready && room;
  assign read_issue  = (state_q == PrMark) && job_valid && job_head.copy && (pend_push_ready || (read_chunk_q != '0)) &&
                       !write_issue && !mark_issue &&
                       (claimed_q + BufferCountWidth'(Burst) <= BufferCountWidth'(BufferDepth));
  assign pass_issue  = (state_q == PrMark) && job_valid && !job_head.copy && pend_push_ready;

  assign job_pop    = pass_issue || (read_issue && dram_req_ready_i && (read_chunk_q == ChunkWidth'(Chunks - 1)));
  assign pend_push  = pass_issue || (read_issue && dram_req_ready_i && (read_chunk_q == '0));
  assign pend_pop   = pend_valid && (!pend_head.copy || (mark_issue && dram_req_ready_i));
  assign slot_clear = pend_pop && pend_head.release_slot;

  hsw_fifo #(
      .Width($bits(job_t)),
      .Depth(4)
  ) u_pend (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(pend_push),
      .push_ready_o(pend_push_ready),
      .push_data_i (job_head),
      .pop_valid_o (pend_valid),
      .pop_ready_i (pend_pop),
      .pop_data_o  (pend_head),
      .count_o     ()
  );

  hsw_fifo #(
      .Width(AxiDataWidth),
      .Depth(BufferDepth)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(copy_word),
      .push_ready_o(),
      .push_data_i (dram_r_i.data),
      .pop_valid_o (buffer_valid),
      .pop_ready_i (buffer_pop),
      .pop_data_o  (buffer_head),
      .count_o     ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_lock_q   <= 1'b0;
      read_chunk_q  <= '0;
      write_chunk_q <= '0;
      done_chunks_q <= 1'b0;
      claimed_q     <= '0;
      arrived_q     <= '0;
      slot_busy_o   <= '0;
    end else begin
      read_lock_q <= read_issue && !dram_req_ready_i;
      if (read_issue && dram_req_ready_i) read_chunk_q <= read_chunk_q + 1'b1;
      if (write_issue && dram_req_ready_i) begin
        write_chunk_q <= write_chunk_q + 1'b1;
        if (write_chunk_q == ChunkWidth'(Chunks - 1)) done_chunks_q <= 1'b1;
      end
      if (pend_pop) done_chunks_q <= 1'b0;
      claimed_q <= claimed_q + ((read_issue && dram_req_ready_i) ? BufferCountWidth'(Burst) : '0) -
                   BufferCountWidth'(buffer_pop);
      arrived_q <= arrived_q + BufferCountWidth'(copy_word) -
                   ((write_issue && dram_req_ready_i) ? BufferCountWidth'(Burst) : '0);
      if (job_push && job_new.release_slot) slot_busy_o[job_new.die] <= 1'b1;
      if (slot_clear) slot_busy_o[pend_head.die] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Requests: zero bursts, then copies and marks, then check bursts

  typedef struct packed {
    logic       zero;
    logic       copy;
    logic [4:0] lane;
  } wdata_t;

  logic zero_issue;
  logic check_issue;
  logic w_valid;
  wdata_t w_head;
  wdata_t w_push;
  logic [3:0] w_beat_q;
  logic req_fire;

  assign zero_issue  = (state_q == PrZero) && (sent_q < words_q) && w_push_ready && room;
  assign check_issue = (state_q == PrCheck) && (sent_q < words_q) && room;

  always_comb begin
    dram_req_valid_o = zero_issue || check_issue || write_issue || mark_issue || read_issue;
    dram_req_o       = '0;
    dram_req_o.write = !check_issue && !read_issue;
    if (write_issue) begin
      dram_req_o.addr = write_addr;
      dram_req_o.len  = 8'(Burst - 1);
    end else if (mark_issue) begin
      dram_req_o.addr = base_i + dram_addr_t'({mark_index[ByteWidth-1:5], 5'd0});
    end else if (read_issue) begin
      dram_req_o.addr = read_addr;
      dram_req_o.len  = 8'(Burst - 1);
    end else begin
      dram_req_o.addr = base_i + (dram_addr_t'(sent_q) << 5);
      dram_req_o.len  = 8'(Burst - 1);
    end
  end

  assign req_fire    = dram_req_valid_o && dram_req_ready_i;
  assign w_push.zero = state_q == PrZero;
  assign w_push.copy = write_issue;
  assign w_push.lane = mark_index[4:0];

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
      .pop_ready_i (dram_w_valid_o && dram_w_ready_i && dram_w_o.last),
      .pop_data_o  (w_head),
      .count_o     ()
  );

  assign buffer_pop = w_valid && w_head.copy && buffer_valid && dram_w_ready_i;

  always_comb begin
    dram_w_o       = '0;
    dram_w_valid_o = w_valid && (!w_head.copy || buffer_valid);
    if (w_head.copy) begin
      dram_w_o.data = buffer_head;
      dram_w_o.strb = '1;
      dram_w_o.last = w_beat_q == 4'(Burst - 1);
    end else if (w_head.zero) begin
      dram_w_o.strb = '1;
      dram_w_o.last = w_beat_q == 4'(Burst - 1);
    end else begin
      for (int b = 0; b < AxiStrbWidth; b++) dram_w_o.data[8*b+:8] = 8'h01;
      dram_w_o.strb = AxiStrbWidth'(1) << w_head.lane;
      dram_w_o.last = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Check: every byte below the total must read 1

  logic [AxiStrbWidth-1:0] lane_bad;
  logic [ByteWidth-1:0] word_first;
  logic copies_idle;

  assign word_first  = {seen_q, 5'd0};
  assign copies_idle = !job_valid && !pend_valid && (claimed_q == '0) && !w_valid && (outstanding_q == '0);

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

        // The check waits for the last copy and mark to be written
        PrMark: begin
          if (check_i && copies_idle) begin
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
  assign unused_presence = ^{generation_i[31:CkptGenWidth], dram_r_i.id, dram_r_i.resp, dram_r_i.last,
                             beat_i.plane_result, beat_i.unit, beat_i.spare.stream, beat_i.spare.aux,
                             beat_i.spare.lba[LbaWidth-1:CkptIndexWidth], mark_index[ByteWidth-1:5], pend_head.rank};

  `HSW_ASSERT(JobsOnlyWhileMarking, job_push |-> (state_q == PrMark))
  `HSW_ASSERT(JobRoom, job_push |-> (job_count != ($clog2(JobDepth) + 1)'(JobDepth)))
  `HSW_ASSERT(CopyWordsClaimed, copy_word |-> (claimed_q != '0))
  `HSW_ASSERT(CopyBufferNotOverrun, claimed_q <= BufferCountWidth'(BufferDepth))
  `HSW_ASSERT(SlotNotTakenTwice, job_push && job_new.release_slot |-> !slot_busy_o[job_new.die])
  `HSW_ASSERT(CheckNeedsQuietWrites, (state_q == PrCheck) |-> !w_valid)
  `HSW_ASSERT_HANDSHAKE(ReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)

endmodule
