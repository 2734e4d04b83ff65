// Superblock requests and data capacity
//
// One request is outstanding at a time, for a stream that holds fewer than two superblocks. The GC, cold and system
// streams ask ahead of the host stream, because GC must always be able to move on: the manager keeps superblocks
// above the reserve for them that it does not grant to the host stream.
//
// Request rule (sb_req port): a request not taken in the cycle it is raised is withdrawn (sb_req_valid_o drops for
// at least one cycle), and the manager takes a request only in a cycle with valid and ready, so nothing is held
// across a refusal. The next request skips every stream refused since the last grant, so a refused stream never
// blocks another one; once every wanting stream has been refused the round starts again from the GC stream. While
// valid is high the stream does not change. Between the grant and its install the opener asks for nothing.
//
// The grant's bad-plane mask gives the good units per page row, and a shift-and-add over the page count gives the
// superblock's units. The footer takes ceil(units / 256) of them, and the rest is data capacity. The grant's erase
// count and open sequence go with the install into the superblock header.
module hsw_alloc_sb_open
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   ready_i,
    input logic                   sys_only_i,
    input logic [            3:0] channels_i,
    input logic [            3:0] dies_i,
    input logic [    PageWidth:0] pages_i,
    input logic [WriteStreams-1:0] want_i,

    output logic      sb_req_valid_o,
    input  logic      sb_req_ready_i,
    output stream_e   sb_req_stream_o,
    input  logic      sb_grant_valid_i,
    input  sb_grant_t sb_grant_i,

    output logic            install_valid_o,
    output logic      [1:0] install_stream_o,
    output sb_id_t          install_sb_o,
    output bad_mask_t       install_bad_o,
    output sb_units_t       install_capacity_o,
    output footer_units_t   install_footer_o,
    output erase_count_t    install_erase_o,
    output seq_t            install_open_seq_o
);

  `include "hsw_assert.svh"

  localparam int unsigned PlanesPerChannel = DiesPerChannel * NumPlanes;
  localparam int unsigned ChannelSumWidth = $clog2(PlanesPerChannel + 1);
  localparam int unsigned RowPlaneWidth = $clog2(NumDies * NumPlanes + 1);
  localparam int unsigned StepWidth = $clog2(PageWidth + 1);
  localparam int unsigned FooterShift = 8;

  typedef enum logic [3:0] {
    OpenIdle,
    OpenRequest,
    OpenGrant,
    OpenCount,
    OpenSum,
    OpenMultiply,
    OpenFooter,
    OpenCapacity,
    OpenInstall
  } open_state_e;

  open_state_e                                          state_q;
  logic        [              1:0]                      stream_q;
  sb_id_t                                               sb_q;
  bad_mask_t                                            bad_q;
  logic        [  NumChannels-1:0][ChannelSumWidth-1:0] channel_sum_q;
  logic        [RowPlaneWidth-1:0]                      row_planes_q;
  logic        [    StepWidth-1:0]                      step_q;
  sb_units_t                                            total_q;
  sb_units_t                                            footer_q;
  sb_units_t                                            capacity_q;
  logic        [              1:0]                      pick;
  logic        [ WriteStreams-1:0]                      refused_q;
  logic        [ WriteStreams-1:0]                      untried;
  logic        [ WriteStreams-1:0]                      candidates;
  erase_count_t                                         erase_q;
  seq_t                                                 open_seq_q;

  // Wanting streams not refused since the last grant, or all wanting streams once each has been refused; GC first,
  // then cold, system and host. Before READY only the checkpoint writes, so only the system stream asks. Otherwise
  // after a power cut the GC and cold write points would open and pre-open superblocks that nothing writes until
  // READY, and could leave the system stream at the reserve with its checkpoint, and so the rebuild, never done.
  logic [WriteStreams-1:0] wanting;

  assign wanting = sys_only_i ? (want_i & (WriteStreams'(1) << StreamSys)) : want_i;
  assign untried = wanting & ~refused_q;
  assign candidates = (untried != '0) ? untried : wanting;

  always_comb begin
    if (candidates[StreamGc]) pick = 2'(StreamGc);
    else if (candidates[StreamCold]) pick = 2'(StreamCold);
    else if (candidates[StreamSys]) pick = 2'(StreamSys);
    else if (candidates[StreamHost]) pick = 2'(StreamHost);
    else pick = 2'(StreamGc);
  end

  // Good planes in use, summed per channel
  logic [NumChannels-1:0][ChannelSumWidth-1:0] channel_sum;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      channel_sum[c] = '0;
      for (int d = 0; d < DiesPerChannel; d++) begin
        for (int p = 0; p < NumPlanes; p++) begin
          if ((4'(c) < channels_i) && (4'(d) < dies_i) && !bad_q[(d*NumChannels+c)*NumPlanes+p]) begin
            channel_sum[c] = channel_sum[c] + ChannelSumWidth'(1);
          end
        end
      end
    end
  end

  logic [RowPlaneWidth-1:0] row_planes;

  always_comb begin
    row_planes = '0;
    for (int c = 0; c < NumChannels; c++)
    row_planes = row_planes + RowPlaneWidth'(channel_sum_q[c]);
  end

  // Units of one page row, then rows times pages one bit per cycle. The page count is widened to every value the
  // step counter can hold, so the bit select never leaves the vector.
  sb_units_t                            row_units;
  logic      [(1 << StepWidth)-1:0] pages_bits;

  assign row_units  = sb_units_t'({row_planes_q, 2'b00});
  assign pages_bits = (1 << StepWidth)'(pages_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= OpenIdle;
      stream_q  <= '0;
      step_q    <= '0;
      refused_q <= '0;
    end else begin
      unique case (state_q)
        OpenIdle: begin
          if (ready_i && (wanting != '0)) begin
            state_q  <= OpenRequest;
            stream_q <= pick;
            if (untried == '0) refused_q <= '0;
          end
        end
        OpenRequest: begin
          if (sb_req_ready_i) begin
            state_q   <= OpenGrant;
            refused_q <= '0;
          end else begin
            // Withdraw and let another stream ask
            state_q             <= OpenIdle;
            refused_q[stream_q] <= 1'b1;
          end
        end
        OpenGrant: if (sb_grant_valid_i) state_q <= OpenCount;
        OpenCount: state_q <= OpenSum;
        OpenSum: begin
          state_q <= OpenMultiply;
          step_q  <= '0;
        end
        OpenMultiply: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepWidth'(PageWidth)) state_q <= OpenFooter;
        end
        OpenFooter: state_q <= OpenCapacity;
        OpenCapacity: state_q <= OpenInstall;
        OpenInstall: state_q <= OpenIdle;
        default: state_q <= OpenIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == OpenGrant) && sb_grant_valid_i) begin
      sb_q    <= sb_grant_i.sb;
      bad_q   <= sb_grant_i.bad_mask;
      erase_q <= sb_grant_i.erase_count;
      open_seq_q <= sb_grant_i.open_seq;
    end
    if (state_q == OpenCount) channel_sum_q <= channel_sum;
    if (state_q == OpenSum) begin
      row_planes_q <= row_planes;
      total_q      <= '0;
    end
    if ((state_q == OpenMultiply) && pages_bits[step_q]) total_q <= total_q + (row_units << step_q);
    if (state_q == OpenFooter)
      footer_q <= (total_q + sb_units_t'((1 << FooterShift) - 1)) >> FooterShift;
    if (state_q == OpenCapacity) capacity_q <= total_q - footer_q;
  end

  assign sb_req_valid_o     = state_q == OpenRequest;
  assign sb_req_stream_o    = stream_e'(stream_q);
  assign install_valid_o    = state_q == OpenInstall;
  assign install_stream_o   = stream_q;
  assign install_sb_o       = sb_q;
  assign install_bad_o      = bad_q;
  assign install_capacity_o = capacity_q;
  assign install_footer_o   = footer_units_t'(footer_q);
  assign install_erase_o    = erase_q;
  assign install_open_seq_o = open_seq_q;

  // Checks
  `HSW_ASSERT(GrantExpected, sb_grant_valid_i |-> state_q == OpenGrant)
  `HSW_ASSERT(CapacityNonZero, install_valid_o |-> capacity_q != '0)
  `HSW_ASSERT(StepInPages, state_q == OpenMultiply |-> step_q <= StepWidth'(PageWidth))
  // The request rule above: a refused request is withdrawn, and only a wanting stream asks
  `HSW_ASSERT(SbReqWithdrawn, sb_req_valid_o && !sb_req_ready_i |=> !sb_req_valid_o)
  `HSW_ASSERT(SbReqWanted, sb_req_valid_o |-> want_i[stream_q])
  `HSW_ASSERT_KNOWN(GrantValidKnown, sb_grant_valid_i)

endmodule
