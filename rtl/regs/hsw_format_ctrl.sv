// Format sequencer and datapath reset
//
// A format must start from the state a reset leaves, even when the drive has run before. We let the host commands in
// flight finish, then stop new DRAM requests and new flash operations at the ports and wait for every one already
// issued to be answered. Once nothing is outstanding, every buffer release has left the completion port and every
// bad-block row of a failure seen meanwhile is in DRAM, we pulse the datapath reset, which takes every unit except the
// register file and the command intake, and only then start the format walks.
module hsw_format_ctrl
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic request_i,
    input  logic anchor_pair_i,
    input  logic [31:0] anchor_gen_i,
    input  logic [31:0] seen_gen_i,
    output logic [31:0] gen_floor_o,
    output logic busy_o,
    output logic drain_o,
    output logic core_rst_no,
    output logic format_start_o,

    // Host ports and copy-dones retired by the intake, to see the command table empty
    input logic        hcmd_accept_i,
    input logic        hcpl_fire_i,
    input cpl_kind_e   hcpl_kind_i,
    input cpl_status_e hcpl_status_i,
    input logic        copy_retire_i,

    // Buffer releases on their way out, from the allocator's queue to the completion port
    input logic release_pending_i,
    input logic hcpl_valid_i,

    // Bad-block row updates queued or in flight in the superblock manager
    input logic row_pending_i,

    // DRAM client requests, held at the multiplexer's inputs
    input  logic [DramClients-1:0] dram_req_valid_i,
    output logic [DramClients-1:0] dram_req_ready_o,
    output logic [DramClients-1:0] dram_req_valid_o,
    input  logic [DramClients-1:0] dram_req_ready_i,

    // AXI port, to see it idle
    input logic    axi_awvalid_i,
    input logic    axi_awready_i,
    input logic    axi_wvalid_i,
    input  logic   axi_bvalid_i,
    input  logic   axi_bready_i,
    output logic   axi_bready_o,
    input logic    axi_arvalid_i,
    input logic    axi_arready_i,
    input  logic   axi_rvalid_i,
    input  logic   axi_rready_i,
    output logic   axi_rready_o,
    input logic    axi_rlast_i,

    // Flash request ports, held between operations
    input  logic          [NumChannels-1:0] fop_req_valid_i,
    output logic          [NumChannels-1:0] fop_req_ready_o,
    input  fop_req_beat_t [NumChannels-1:0] fop_req_i,
    output logic          [NumChannels-1:0] fop_req_valid_o,
    input  logic          [NumChannels-1:0] fop_req_ready_i,
    input  logic          [NumChannels-1:0] fop_sts_fire_i,
    input  fop_sts_beat_t [NumChannels-1:0] fop_sts_i
);

  `include "hsw_assert.svh"

  localparam int unsigned HostCountWidth = $clog2(CmdSlots) + 1;
  localparam int unsigned AxiCountWidth = 10;
  localparam int unsigned FlashCountWidth = 9;
  localparam int unsigned QuietCycles = 15;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned SettleCycles = 7;
  localparam int unsigned TimerWidth = 4;

  typedef enum logic [2:0] {
    StIdle     = 3'd0,
    StCommands = 3'd1,
    StPorts    = 3'd2,
    StReset    = 3'd3,
    StStart    = 3'd4,
    StSettle   = 3'd5
  } state_e;

  state_e state_q;
  logic [TimerWidth-1:0] timer_q;
  logic hold_q;
  logic core_rst_nq;
  logic start_q;

  // Host commands in the table: accepted and not yet retired. A BUFFER_HIT read stays until the intake matches its
  // copy-done. We take the retirement from the intake rather than the copy-done port, because a copy-done owed from
  // before a reset matches nothing and is dropped there.
  logic [HostCountWidth-1:0] host_count_q;
  logic host_retire;

  assign host_retire = hcpl_fire_i && (hcpl_kind_i == CplCmdDone) && (hcpl_status_i != StatusBufferHit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_count_q <= '0;
    end else begin
      host_count_q <= host_count_q + HostCountWidth'(hcmd_accept_i) - HostCountWidth'(host_retire) -
                      HostCountWidth'(copy_retire_i);
    end
  end

  // AXI bursts issued and not answered
  logic [AxiCountWidth-1:0] axi_write_count_q;
  logic [AxiCountWidth-1:0] axi_read_count_q;
  logic axi_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_write_count_q <= '0;
      axi_read_count_q  <= '0;
    end else begin
      axi_write_count_q <= axi_write_count_q + AxiCountWidth'(axi_awvalid_i && axi_awready_i) -
                           AxiCountWidth'(axi_bvalid_i && axi_bready_o);
      axi_read_count_q <= axi_read_count_q + AxiCountWidth'(axi_arvalid_i && axi_arready_i) -
                          AxiCountWidth'(axi_rvalid_i && axi_rready_o && axi_rlast_i);
    end
  end

  // The port keeps bready and rready high while only the datapath is in reset, as it does outside reset. Nothing is
  // outstanding then, so no response can be lost.
  // The multiplexer raises its own a cycle after its reset ends.
  logic response_ready_q;
  logic core_up_q;
  logic core_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_ready_q <= 1'b0;
      core_up_q        <= 1'b0;
    end else begin
      response_ready_q <= 1'b1;
      core_up_q        <= core_rst_nq;
    end
  end

  assign core_ready   = core_rst_nq && core_up_q;
  assign axi_bready_o = core_ready ? axi_bready_i : response_ready_q;
  assign axi_rready_o = core_ready ? axi_rready_i : response_ready_q;

  assign axi_idle = (axi_write_count_q == '0) && (axi_read_count_q == '0) && !axi_awvalid_i && !axi_wvalid_i &&
                    !axi_arvalid_i;

  // Flash operations issued and not answered. A request is a header and unit beats, a status likewise.
  logic [NumChannels-1:0] fop_mid_q;
  logic [NumChannels-1:0] fop_shown_q;
  logic [NumChannels-1:0] fop_open;
  logic [NumChannels-1:0] fop_header_fire;
  logic [NumChannels-1:0] fop_done;
  logic [FlashCountWidth-1:0] flash_count_q;
  logic [FlashCountWidth-1:0] flash_issued;
  logic [FlashCountWidth-1:0] flash_answered;
  logic flash_idle;

  assign fop_open        = ~{NumChannels{hold_q}} | fop_mid_q | fop_shown_q;
  assign fop_req_valid_o = fop_req_valid_i & fop_open;
  assign fop_req_ready_o = fop_req_ready_i & fop_open;

  always_comb begin
    flash_issued   = '0;
    flash_answered = '0;
    for (int c = 0; c < NumChannels; c++) begin
      fop_header_fire[c] = fop_req_valid_o[c] && fop_req_ready_i[c] && !fop_mid_q[c];
      fop_done[c]        = fop_sts_fire_i[c] && fop_sts_i[c].last;
      flash_issued       = flash_issued + FlashCountWidth'(fop_header_fire[c]);
      flash_answered     = flash_answered + FlashCountWidth'(fop_done[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fop_mid_q     <= '0;
      fop_shown_q   <= '0;
      flash_count_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (fop_req_valid_o[c] && fop_req_ready_i[c]) fop_mid_q[c] <= !fop_req_i[c].last;
      end
      fop_shown_q   <= fop_req_valid_o & ~fop_req_ready_i;
      flash_count_q <= flash_count_q + flash_issued - flash_answered;
    end
  end

  assign flash_idle = (flash_count_q == '0) && (fop_mid_q == '0) && (fop_req_valid_o == '0);

  // DRAM requests: a request already shown keeps its place until taken. The superblock manager is never held,
  // because a program or erase failure that reports during the drain must still write its bad-block row, which the
  // format keeps. Its other requests end once the flash ports are held.
  logic [DramClients-1:0] dram_shown_q;
  logic [DramClients-1:0] dram_open;

  assign dram_open        = ~{DramClients{hold_q}} | dram_shown_q | (DramClients'(1) << DramClientSbMgr);
  assign dram_req_valid_o = dram_req_valid_i & dram_open;
  assign dram_req_ready_o = dram_req_ready_i & dram_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dram_shown_q <= '0;
    end else begin
      dram_shown_q <= dram_req_valid_o & ~dram_req_ready_i;
    end
  end

  // Sequence. The port idle flag is registered, because the flash and DRAM valids arrive late in the cycle. Once
  // the hold is up no new request can pass, so a flag one cycle old only adds a cycle to the quiet time.
  logic ports_idle;
  logic ports_idle_q;
  logic reset_enter;
  logic reset_hold;

  // Releases of die-pages programmed before the hold leave before the reset, so none of the old drive follows READY
  assign ports_idle  = axi_idle && flash_idle && (dram_req_valid_o == '0) && !release_pending_i && !hcpl_valid_i &&
                       !row_pending_i;
  assign reset_enter = (state_q == StPorts) && ports_idle_q && (timer_q == TimerWidth'(QuietCycles));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ports_idle_q <= 1'b0;
    end else begin
      ports_idle_q <= ports_idle;
    end
  end
  assign reset_hold  = (state_q == StReset) && (timer_q != TimerWidth'(ResetCycles - 1));

  // The datapath reset comes straight from a flop, written once per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_rst_nq <= 1'b0;
    end else begin
      core_rst_nq <= !(reset_enter || reset_hold);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      timer_q <= '0;
      hold_q  <= 1'b0;
      start_q <= 1'b0;
    end else begin
      start_q <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (request_i) state_q <= StCommands;
        end

        // An anchor step that has just switched superblocks erases the one it left first, so that the format's own
        // anchor erases never leave an older anchor behind
        StCommands: begin
          if ((host_count_q == '0) && !anchor_pair_i) begin
            state_q <= StPorts;
            hold_q  <= 1'b1;
            timer_q <= '0;
          end
        end

        // Ports must stay quiet for a while, because requests granted before the hold still travel inside the
        // multiplexer for a few cycles
        StPorts: begin
          if (!ports_idle_q) begin
            timer_q <= '0;
          end else if (reset_enter) begin
            state_q <= StReset;
            timer_q <= '0;
          end else begin
            timer_q <= timer_q + 1'b1;
          end
        end

        StReset: begin
          if (timer_q == TimerWidth'(ResetCycles - 1)) begin
            state_q <= StStart;
            timer_q <= '0;
            hold_q  <= 1'b0;
          end else begin
            timer_q <= timer_q + 1'b1;
          end
        end

        StStart: begin
          state_q <= StSettle;
          start_q <= 1'b1;
        end

        // Busy covers the cycles before the units raise their own format busy
        StSettle: begin
          if (timer_q == TimerWidth'(SettleCycles)) begin
            state_q <= StIdle;
            timer_q <= '0;
          end else begin
            timer_q <= timer_q + 1'b1;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // Highest generation known, kept through the datapath reset so that the format's anchors count on from it: the
  // last anchor written or loaded, or the highest anchor that a failed rebuild read
  logic [31:0] gen_floor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_floor_q <= '0;
    end else if (core_rst_nq && (state_q == StIdle || state_q == StCommands || state_q == StPorts)) begin
      gen_floor_q <= (seen_gen_i > anchor_gen_i) ? seen_gen_i : anchor_gen_i;
    end
  end

  assign gen_floor_o    = gen_floor_q;
  assign busy_o         = state_q != StIdle;
  assign drain_o        = state_q == StCommands;
  assign core_rst_no    = core_rst_nq;
  assign format_start_o = start_q;

  // Checks
  `HSW_ASSERT(RequestOnlyIdle, request_i |-> state_q == StIdle)
  `HSW_ASSERT(ResetOnlyWhenQuiet, !core_rst_nq && state_q == StReset |-> axi_idle && flash_idle)
  `HSW_ASSERT(QuietAtReset, reset_enter |-> ports_idle)
  `HSW_ASSERT(HostCountNoUnderflow,
              32'(host_count_q) + 32'(hcmd_accept_i) >= 32'(host_retire) + 32'(copy_retire_i))
  `HSW_ASSERT(NoResponseInDatapathReset, !core_ready |-> !axi_bvalid_i && !axi_rvalid_i)
  `HSW_ASSERT(AxiWriteNoUnderflow, axi_bvalid_i && axi_bready_o |-> axi_write_count_q != '0)
  `HSW_ASSERT(AxiReadNoUnderflow, axi_rvalid_i && axi_rready_o && axi_rlast_i |-> axi_read_count_q != '0)
  `HSW_ASSERT(FlashNoUnderflow, 32'(flash_count_q) + 32'(flash_issued) >= 32'(flash_answered))
  `HSW_ASSERT(NoReleaseAtReset, reset_enter |-> !release_pending_i && !hcpl_valid_i)
  `HSW_ASSERT_KNOWN(RequestKnown, request_i)

endmodule
