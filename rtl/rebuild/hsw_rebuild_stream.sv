// One stream's reader for the rebuild merge
//
// We walk the stream's chain oldest first and read each superblock's footer image from DRAM in order, from the
// stream's ring of image areas. Each image is read once the collect step reports it built, and its area is freed
// for the next pick as soon as its last word has come back. A slot
// iterator over the good planes of the superblock, in placement order, gives every entry its PPA. A footer that was
// read whole uses the loaded bad-block word, and a scanned image every plane of the dies in use. Entries that are
// not data, or not newer than the checkpoint, are dropped here, and the rest wait one at a time for the merge.
module hsw_rebuild_stream
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
#(
    parameter logic [DramLocalIdWidth-1:0] ReadId = '0,
    parameter logic [1:0]                  Stream = '0,
    parameter bit                          Journal = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 start_i,
    input  logic                 chain_valid_i,
    input  sb_id_t               chain_tail_i,
    input  logic                 built_i,
    output logic                 freed_o,
    input  logic [AreaCount-1:0] footer_found_i,
    input  seq_t                 c_i,
    input  logic [PageWidth:0]   pages_i,
    input  logic [NumDies-1:0]   dies_i,
    input  dram_addr_t           scratch_base_i,
    input  dram_addr_t           bbt_base_i,
    output logic                 exhausted_o,

    // Next entry: data newer than the checkpoint
    output logic valid_o,
    input  logic pop_i,
    output lba_t lba_o,
    output ppa_t ppa_o,
    output seq_t seq_o,

    // Highest sequence among every entry read
    output seq_t max_seq_o,

    // Link RAM, shared
    output logic     link_req_o,
    input  logic     link_gnt_i,
    output sb_id_t   link_sb_o,
    input  sb_link_t link_data_i,

    // DRAM reads, shared; beats with this stream's ID come back in order
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i
);

  `include "hsw_assert.svh"

  localparam int unsigned BurstWords = 16;
  localparam int unsigned BufferWords = 32;
  localparam int unsigned EntryCountWidth = SbOffsetWidth + 1;

  typedef enum logic [3:0] {
    StrIdle,
    StrWait,
    StrBbtReq,
    StrBbtWait,
    StrCount,
    StrLinkDies,
    StrRun,
    StrLink,
    StrLinkData,
    StrDone
  } stream_state_e;

  stream_state_e state_q;
  sb_id_t sb_q;
  logic [RingWidth-1:0] ring_q;
  logic [RingWidth:0] ready_q;
  logic [AreaWidth-1:0] area_index;
  dram_addr_t area_q;
  logic [NumDies*NumPlanes-1:0] good_q;
  logic [DieWidth-1:0] count_die_q;
  logic [EntryCountWidth-1:0] row_units_q;
  logic [EntryCountWidth-1:0] words_q;
  logic [EntryCountWidth-1:0] asked_q;
  logic [$clog2(BufferWords):0] in_flight_q;
  seq_t max_seq_q;

  function automatic logic [2:0] count_planes(logic [NumPlanes-1:0] planes);
    logic [2:0] count;
    count = '0;
    for (int p = 0; p < NumPlanes; p++) count = count + 3'(planes[p]);
    return count;
  endfunction

  function automatic logic [1:0] lowest_plane(logic [NumPlanes-1:0] planes);
    logic [1:0] found;
    found = '0;
    for (int p = NumPlanes - 1; p >= 0; p--) begin
      if (planes[p]) found = 2'(p);
    end
    return found;
  endfunction

  // Next die with a good plane after each die, built backwards once per superblock; bit 6 set for none
  logic [NumDies-1:0][DieWidth:0] next_die_q;
  logic [DieWidth:0] carry_q;
  logic [DieWidth-1:0] first_die_q;
  logic [DieWidth-1:0] link_die_q;

  // ---------------------------------------------------------------------------
  // Image reads

  logic req_valid_q;
  dram_req_t req_q;
  logic word_valid;
  logic word_pop;
  logic [AxiDataWidth-1:0] word;
  logic [$clog2(BufferWords):0] word_count;
  logic my_beat;
  logic ask;

  assign my_beat = dram_r_valid_i && (dram_r_i.id[DramLocalIdWidth-1:0] == ReadId);
  assign ask     = (state_q == StrRun) && (asked_q < words_q) && !req_valid_q &&
                   (32'(word_count) + 32'(in_flight_q) + BurstWords <= BufferWords);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      asked_q     <= '0;
      in_flight_q <= '0;
    end else begin
      if (req_valid_q && dram_req_ready_i) req_valid_q <= 1'b0;
      if (state_q == StrCount) asked_q <= '0;
      if (state_q == StrBbtReq) begin
        req_valid_q <= 1'b1;
        req_q.write <= 1'b0;
        req_q.addr  <= bbt_base_i + (dram_addr_t'(sb_q) << SbtWordShift);
        req_q.len   <= '0;
        req_q.id    <= ReadId;
      end else if (ask) begin
        req_valid_q <= 1'b1;
        req_q.write <= 1'b0;
        req_q.addr  <= area_q + (dram_addr_t'(asked_q) << 5);
        req_q.len   <= 8'(BurstWords - 1);
        req_q.id    <= ReadId;
        asked_q     <= asked_q + EntryCountWidth'(BurstWords);
      end
      in_flight_q <= in_flight_q + (ask ? ($clog2(BufferWords) + 1)'(BurstWords) : '0) -
                     ($clog2(BufferWords) + 1)'(my_beat && (state_q == StrRun));
    end
  end

  assign dram_req_valid_o = req_valid_q;
  assign dram_req_o       = req_q;

  hsw_fifo #(
      .Width(AxiDataWidth),
      .Depth(BufferWords)
  ) u_words (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (state_q == StrCount),
      .push_valid_i(my_beat && (state_q == StrRun)),
      .push_ready_o(),
      .push_data_i (dram_r_i.data),
      .pop_valid_o (word_valid),
      .pop_ready_i (word_pop),
      .pop_data_o  (word),
      .count_o     (word_count)
  );

  // ---------------------------------------------------------------------------
  // Slot iterator: one entry per cycle, lower half of a word first

  logic half_q;
  logic [PageWidth-1:0] page_q;
  logic [DieWidth-1:0] die_q;
  logic [1:0] plane_q;
  logic [1:0] unit_q;
  logic [EntryCountWidth-1:0] slots_left_q;
  logic [127:0] entry;
  logic take;
  logic keep;
  logic [NumPlanes-1:0] planes_above;
  logic [DieWidth:0] die_after;
  logic [NumPlanes-1:0] next_die_planes;
  logic [NumPlanes-1:0] first_die_planes;
  logic head_valid_q;

  assign entry      = half_q ? word[255:128] : word[127:0];
  assign take       = (state_q == StrRun) && word_valid && (slots_left_q != '0) && (!head_valid_q || pop_i);
  assign word_pop   = take && half_q;
  // The system stream offers its journal units instead of data
  // A void entry names a slot whose program failed; its re-placement carries the record
  assign keep       = entry[32] && !entry[33] && (entry[42:40] == (Journal ? SpareJournal : SpareData)) &&
                      (entry[127:64] > c_i);
  assign planes_above     = good_q[die_q*NumPlanes+:NumPlanes] & ~((NumPlanes'(2) << plane_q) - 1'b1);
  assign die_after        = next_die_q[die_q];
  assign next_die_planes  = good_q[die_after[DieWidth-1:0]*NumPlanes+:NumPlanes];
  assign first_die_planes = good_q[first_die_q*NumPlanes+:NumPlanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q        <= 1'b0;
      page_q        <= '0;
      die_q         <= '0;
      plane_q       <= '0;
      unit_q        <= '0;
      slots_left_q  <= '0;
      head_valid_q  <= 1'b0;
      lba_o         <= '0;
      ppa_o         <= '0;
      seq_o         <= '0;
      max_seq_q     <= '0;
    end else begin
      if (state_q == StrIdle && start_i) max_seq_q <= '0;
      if (pop_i) head_valid_q <= 1'b0;
      if ((state_q == StrLinkDies) && (link_die_q == '0)) begin
        half_q  <= 1'b0;
        page_q  <= '0;
        unit_q  <= '0;
        die_q   <= (good_q[NumPlanes-1:0] != '0) ? '0 : carry_q[DieWidth-1:0];
        plane_q <= lowest_plane((good_q[NumPlanes-1:0] != '0) ? good_q[NumPlanes-1:0] :
                                                               good_q[carry_q[DieWidth-1:0]*NumPlanes+:NumPlanes]);
      end
      if (state_q == StrCount && count_die_q == DieWidth'(NumDies - 1)) begin
        slots_left_q  <= (EntryCountWidth)'(pages_i * (row_units_q + EntryCountWidth'({count_planes(
            good_q[NumDies*NumPlanes-1-:NumPlanes]), 2'b00})));
      end
      if (take) begin
        half_q       <= !half_q;
        slots_left_q <= slots_left_q - 1'b1;
        if (entry[127:64] > max_seq_q) max_seq_q <= entry[127:64];
        if (keep) begin
          head_valid_q <= 1'b1;
          lba_o        <= entry[31:0];
          ppa_o        <= {sb_q, page_q, die_q, plane_q, unit_q};
          seq_o        <= entry[127:64];
        end
        // Placement order: unit, then good plane of the die, then die, then page
        unit_q <= unit_q + 1'b1;
        if (unit_q == 2'd3) begin
          if (planes_above != '0) begin
            plane_q <= lowest_plane(planes_above);
          end else if (!die_after[DieWidth]) begin
            die_q   <= die_after[DieWidth-1:0];
            plane_q <= lowest_plane(next_die_planes);
          end else begin
            page_q  <= page_q + 1'b1;
            die_q   <= first_die_q;
            plane_q <= lowest_plane(first_die_planes);
          end
        end
      end
    end
  end

  assign valid_o = head_valid_q;

  // ---------------------------------------------------------------------------
  // Chain walk

  logic image_read;

  assign area_index = {Stream, ring_q};
  assign image_read = (state_q == StrRun) && (slots_left_q == '0) && (asked_q >= words_q) && (in_flight_q == '0);
  assign freed_o    = image_read;

  // Images built and not yet started on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else if (start_i) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready_q + (RingWidth + 1)'(built_i) - (RingWidth + 1)'((state_q == StrWait) && (ready_q != '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StrIdle;
      sb_q        <= '0;
      ring_q      <= '0;
      area_q      <= '0;
      good_q      <= '0;
      count_die_q <= '0;
      row_units_q <= '0;
      words_q     <= '0;
      next_die_q  <= '0;
      carry_q     <= '0;
      first_die_q <= '0;
      link_die_q  <= '0;
    end else begin
      unique case (state_q)
        StrIdle: begin
          if (start_i) begin
            sb_q    <= chain_tail_i;
            ring_q  <= '0;
            state_q <= chain_valid_i ? StrWait : StrDone;
          end
        end

        StrWait: begin
          if (ready_q != '0) state_q <= StrBbtReq;
        end

        StrBbtReq: begin
          area_q  <= scratch_base_i + ((dram_addr_t'(area_index) + 1'b1) << AreaShift);
          state_q <= StrBbtWait;
        end

        StrBbtWait: begin
          if (my_beat) begin
            for (int d = 0; d < NumDies; d++) begin
              good_q[d*NumPlanes+:NumPlanes] <= !dies_i[d] ? '0 :
                  footer_found_i[area_index] ? ~dram_r_i.data[d*NumPlanes+:NumPlanes] : '1;
            end
            count_die_q <= '0;
            row_units_q <= '0;
            state_q     <= StrCount;
          end
        end

        // Good units in a page row, one die per cycle
        StrCount: begin
          count_die_q <= count_die_q + 1'b1;
          row_units_q <= row_units_q + EntryCountWidth'({count_planes(good_q[count_die_q*NumPlanes+:NumPlanes]), 2'b00});
          if (count_die_q == DieWidth'(NumDies - 1)) begin
            words_q    <= EntryCountWidth'(pages_i * (row_units_q + EntryCountWidth'({count_planes(
                good_q[NumDies*NumPlanes-1-:NumPlanes]), 2'b00}))) >> 1;
            link_die_q <= DieWidth'(NumDies - 1);
            carry_q    <= {1'b1, DieWidth'(0)};
            state_q    <= StrLinkDies;
          end
        end

        // Backwards over the dies: each learns the next die with a good plane
        StrLinkDies: begin
          next_die_q[link_die_q] <= carry_q;
          if (good_q[link_die_q*NumPlanes+:NumPlanes] != '0) carry_q <= {1'b0, link_die_q};
          link_die_q <= link_die_q - 1'b1;
          if (link_die_q == '0) begin
            first_die_q <= (good_q[NumPlanes-1:0] != '0) ? '0 : carry_q[DieWidth-1:0];
            state_q     <= StrRun;
          end
        end

        StrRun: begin
          if (image_read) begin
            ring_q  <= ring_q + 1'b1;
            state_q <= StrLink;
          end
        end

        StrLink: begin
          if (link_gnt_i) state_q <= StrLinkData;
        end

        StrLinkData: begin
          if (link_data_i.next_sb == SbNone) begin
            state_q <= StrDone;
          end else begin
            sb_q    <= link_data_i.next_sb;
            state_q <= StrWait;
          end
        end

        StrDone: begin
          if (start_i) begin
            sb_q    <= chain_tail_i;
            ring_q  <= '0;
            state_q <= chain_valid_i ? StrWait : StrDone;
          end
        end

        default: state_q <= StrIdle;
      endcase
    end
  end

  assign link_req_o  = state_q == StrLink;
  assign link_sb_o   = sb_q;
  assign exhausted_o = (state_q == StrDone) && !head_valid_q;
  assign max_seq_o   = max_seq_q;

  logic unused_stream;
  assign unused_stream = ^{dram_r_i.resp, dram_r_i.last, link_data_i, entry[63:43], entry[39:34]};

  `HSW_ASSERT(BeatsOnlyAsked, my_beat && (state_q == StrRun) |-> in_flight_q != '0)
  `HSW_ASSERT(IteratorOnGoodPlane, (state_q == StrRun) && (slots_left_q != '0) |-> good_q[{die_q, plane_q}])
  `HSW_ASSERT_HANDSHAKE(ReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)
  `HSW_ASSERT(BuiltWithinRing, ready_q <= (RingWidth + 1)'(AreasPerStream))

endmodule
