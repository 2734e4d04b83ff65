// Format fill engine for the DRAM tables
//
// On start we zero the map table and then the used rows of each superblock's validity bitmap, walking one region at
// a time and cutting each region into INCR write bursts of up to 16 beats that never cross a 512-byte boundary (and
// so never a 4 KiB one). Requests go out back to back while the write-data FIFO and the response budget allow, the
// W channel replays the queued burst lengths with zero data, and done is raised once every burst has its B.
module hsw_format
  import hsw_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  cfg_t cfg_i,
    input  logic start_i,
    output logic done_o,
    output logic busy_o,

    // DRAM client port
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    output logic      dram_w_valid_o,
    input  logic      dram_w_ready_i,
    output axi_w_t    dram_w_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i,
    input  logic      dram_b_valid_i,
    input  axi_b_t    dram_b_i
);

  `include "hsw_assert.svh"

  localparam int unsigned BeatBytesLog = 5;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned BeatCountWidth = LbaWidth - 2;
  localparam int unsigned BitmapSbShift = 17;
  localparam int unsigned BeatsPerRowLog = 2;
  localparam int unsigned MaxOutstanding = 32;
  localparam int unsigned OutstandingWidth = $clog2(MaxOutstanding) + 1;
  localparam int unsigned WriteQueueDepth = 4;
  localparam int unsigned LbasPerBeatLog = 3;

  typedef logic [BeatCountWidth-1:0] beat_count_t;

  typedef struct packed {
    logic [7:0] len;
    logic       partial;
  } write_entry_t;

  // Configuration taken at start
  logic [LbasPerBeatLog-1:0] map_tail_q;
  logic [BlockWidth:0] blocks_q;
  logic [PageWidth:0] pages_q;

  // Walk state
  logic busy_q;
  logic in_map_q;
  logic walk_done_q;
  logic [BlockWidth:0] sb_q;
  dram_addr_t sb_base_q;
  dram_addr_t addr_q;
  beat_count_t beats_left_q;
  logic req_valid_q;
  dram_req_t req_q;
  write_entry_t req_entry_q;
  logic [OutstandingWidth-1:0] outstanding_q;

  logic start;
  logic req_fire;
  logic load;
  logic next_region;
  logic has_next_sb;
  logic [4:0] to_boundary;
  beat_count_t burst_beats;
  logic write_queue_ready;
  logic [$clog2(WriteQueueDepth):0] write_queue_count;
  logic finish;

  assign start = start_i && !busy_q;
  assign req_fire = req_valid_q && dram_req_ready_i;

  // Next burst: up to 16 beats, stopping at the next 512-byte boundary and at the region end
  assign to_boundary = 5'(MaxBurstBeats) - {1'b0, addr_q[BeatBytesLog+:4]};
  assign burst_beats = (beats_left_q < beat_count_t'(to_boundary)) ? beats_left_q : beat_count_t'(to_boundary);

  // Room for the request being loaded and for the one still waiting
  assign load = busy_q && !walk_done_q && (beats_left_q != '0) && (!req_valid_q || req_fire) &&
                (32'(write_queue_count) < WriteQueueDepth - 1) && (32'(outstanding_q) < MaxOutstanding - 1);

  assign next_region = busy_q && !walk_done_q && (beats_left_q == '0);
  assign has_next_sb = in_map_q ? (blocks_q != '0) : (sb_q + 1'b1 < blocks_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      in_map_q     <= 1'b0;
      walk_done_q  <= 1'b0;
      sb_q         <= '0;
      sb_base_q    <= '0;
      addr_q       <= '0;
      beats_left_q <= '0;
      map_tail_q   <= '0;
      blocks_q     <= '0;
      pages_q      <= '0;
    end else if (start) begin
      busy_q       <= 1'b1;
      in_map_q     <= 1'b1;
      walk_done_q  <= 1'b0;
      sb_q         <= '0;
      sb_base_q    <= {cfg_i.bitmap_base[AxiAddrWidth-1:BeatBytesLog], BeatBytesLog'(0)};
      addr_q       <= {cfg_i.map_base[AxiAddrWidth-1:BeatBytesLog], BeatBytesLog'(0)};
      beats_left_q <= beat_count_t'((33'(cfg_i.lba_count) + 33'd7) >> LbasPerBeatLog);
      map_tail_q   <= cfg_i.lba_count[LbasPerBeatLog-1:0];
      blocks_q     <= cfg_i.blocks_per_plane;
      pages_q      <= cfg_i.pages_per_block;
    end else if (finish) begin
      busy_q <= 1'b0;
    end else if (next_region) begin
      // Map done or superblock done: move to the next superblock's bitmap rows
      if (!has_next_sb || pages_q == '0) begin
        walk_done_q <= 1'b1;
      end else begin
        in_map_q     <= 1'b0;
        addr_q       <= in_map_q ? sb_base_q : sb_base_q + (dram_addr_t'(1) << BitmapSbShift);
        sb_base_q    <= in_map_q ? sb_base_q : sb_base_q + (dram_addr_t'(1) << BitmapSbShift);
        sb_q         <= in_map_q ? '0 : sb_q + 1'b1;
        beats_left_q <= beat_count_t'(pages_q) << BeatsPerRowLog;
      end
    end else if (load) begin
      addr_q       <= addr_q + (dram_addr_t'(burst_beats) << BeatBytesLog);
      beats_left_q <= beats_left_q - burst_beats;
    end
  end

  // Request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      req_entry_q <= '0;
    end else if (load) begin
      req_valid_q         <= 1'b1;
      req_q.write         <= 1'b1;
      req_q.addr          <= addr_q;
      req_q.len           <= 8'(burst_beats - 1'b1);
      req_q.id            <= '0;
      req_entry_q.len     <= 8'(burst_beats - 1'b1);
      req_entry_q.partial <= in_map_q && (burst_beats == beats_left_q) && (map_tail_q != '0);
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  assign dram_req_valid_o = req_valid_q;
  assign dram_req_o = req_q;

  // Responses still owed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (req_fire && !dram_b_valid_i) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (dram_b_valid_i && !req_fire) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // Write data, zero beats in request order
  logic write_valid;
  write_entry_t write_head;
  logic [7:0] beat_q;
  logic write_last;
  logic write_fire;
  logic [AxiStrbWidth-1:0] tail_strb;

  hsw_fifo #(
      .Width($bits(write_entry_t)),
      .Depth(WriteQueueDepth)
  ) u_write_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(req_fire),
      .push_ready_o(write_queue_ready),
      .push_data_i (req_entry_q),
      .pop_valid_o (write_valid),
      .pop_ready_i (write_fire && write_last),
      .pop_data_o  (write_head),
      .count_o     (write_queue_count)
  );

  assign write_last = (beat_q == write_head.len);
  assign write_fire = write_valid && dram_w_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (write_fire) begin
      beat_q <= write_last ? '0 : beat_q + 1'b1;
    end
  end

  // The last map beat covers lba_count mod 8 entries of four bytes
  always_comb begin
    for (int unsigned entry = 0; entry < (1 << LbasPerBeatLog); entry++) begin
      tail_strb[entry*4+:4] = {4{entry < 32'(map_tail_q)}};
    end
  end

  assign dram_w_valid_o = write_valid;
  assign dram_w_o.data = '0;
  assign dram_w_o.strb = (write_last && write_head.partial) ? tail_strb : '1;
  assign dram_w_o.last = write_last;

  // Completion
  assign finish = busy_q && walk_done_q && !req_valid_q && !write_valid && (outstanding_q == '0);
  assign done_o = finish;
  assign busy_o = busy_q;

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{dram_r_valid_i, dram_r_i, dram_b_i, cfg_i};

  // Checks
  `HSW_ASSERT_HANDSHAKE(ReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)
  `HSW_ASSERT_HANDSHAKE(WHandshake, dram_w_valid_o, dram_w_ready_i, dram_w_o)
  `HSW_ASSERT(WriteQueueNeverFull, req_fire |-> write_queue_ready)
  `HSW_ASSERT(NoUnexpectedB, dram_b_valid_i |-> outstanding_q != '0 || req_fire)
  `HSW_ASSERT(OutstandingBounded, 32'(outstanding_q) <= MaxOutstanding)
  `HSW_ASSERT(NoReadData, !dram_r_valid_i)
  `HSW_ASSERT(MapBaseAligned, start |-> cfg_i.map_base[BeatBytesLog-1:0] == '0)
  `HSW_ASSERT(BitmapBaseAligned, start |-> cfg_i.bitmap_base[BeatBytesLog-1:0] == '0)
  `HSW_ASSERT(BurstInRange, load |-> burst_beats != '0 && 32'(burst_beats) <= MaxBurstBeats)
  `HSW_ASSERT_KNOWN(StartKnown, start_i)
  `HSW_ASSERT_KNOWN(BValidKnown, dram_b_valid_i)

endmodule
