// Bad-block table row updates
//
// Erase failures and planes retired after a program failure queue here, and each sets its planes in the
// superblock's 32-byte row in DRAM by one read-modify-write at a time through the manager's request register. Half
// the queue stays free for erase failures, which cannot wait. While a FORMAT that moves the table drains, a second
// read-modify-write sets the same planes in the row at the format's base. A retired plane raises its exception once
// its rows have been written. An erase failure outside format then hands one retirement record per failed plane (drop
// page 0) to the journal before its erase job may go on, so the record takes its sequence before the superblock can
// be granted again.
module hsw_sb_bbt
  import hsw_pkg::*;
#(
    parameter int unsigned JobWidth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Erase failures, with the erase job that waits for its row
    input  logic                   erase_fail_valid_i,
    input  logic   [JobWidth-1:0]  erase_fail_job_i,
    input  sb_id_t                 erase_fail_sb_i,
    input  die_t                   erase_fail_die_i,
    input  logic   [NumPlanes-1:0] erase_fail_planes_i,
    output logic                   fix_done_o,
    output logic   [JobWidth-1:0]  fix_done_job_o,

    // Retirement records of erase failures to the journal; format's own checkpoint copies the rows instead
    input  logic        journal_en_i,
    output logic        jrnl_valid_o,
    input  logic        jrnl_ready_i,
    output retire_rec_t jrnl_o,

    // Planes retired after a program failure
    input  logic        retire_valid_i,
    output logic        retire_ready_o,
    input  retire_rec_t retire_i,

    // Row read and write through the manager's request register
    output sb_id_t row_sb_o,
    output logic   read_want_o,
    input  logic   read_fire_i,
    input  logic   read_data_valid_i,
    input  axi_r_t read_data_i,
    output logic   write_want_o,
    input  logic   write_fire_i,
    output logic   reads_blocked_o,
    input  logic   write_request_out_i,
    output logic   row_next_o,
    output logic   dram_w_valid_o,
    input  logic   dram_w_ready_i,
    output axi_w_t dram_w_o,
    input  logic   dram_b_valid_i,

    // Table of an accepted FORMAT, while the drive it replaces drains
    input logic                next_valid_i,
    input logic [BlockWidth:0] next_blocks_i,

    // A row update queued or on its way to DRAM
    output logic busy_o,

    // Retirement exception, waiting while the lane is taken
    input  logic lane_busy_i,
    output logic exc_valid_o,
    output exc_t exc_o
);

  `include "hsw_assert.svh"

  localparam int unsigned FailDepth = 16;

  typedef struct packed {
    logic [JobWidth-1:0]  job;
    sb_id_t               sb;
    die_t                 die;
    logic [NumPlanes-1:0] planes;
    logic                 retire;
  } fail_t;

  typedef enum logic [2:0] {
    FixIdle,
    FixRead,
    FixReadWait,
    FixWrite,
    FixData,
    FixResp,
    FixNext,
    FixJournal
  } fix_state_e;

  fix_state_e                        state_q;
  fail_t                             fix_q;
  bad_mask_t                         row_q;
  logic                              head_valid;
  fail_t                             head;
  logic                              pop;
  logic                              push_ready;
  logic       [$clog2(FailDepth):0]  count;
  logic                              retire_take;
  logic       [       NumPlanes-1:0] jrnl_left_q;
  logic       [      PlaneWidth-1:0] jrnl_plane;
  logic                              jrnl_last;
  logic                              next_q;
  logic                              next_want;
  logic                              row_done;
  logic                              to_journal;

  assign retire_ready_o = !erase_fail_valid_i && (32'(count) < FailDepth / 2);
  assign retire_take = retire_valid_i && retire_ready_o;

  hsw_fifo #(
      .Width($bits(fail_t)),
      .Depth(FailDepth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(erase_fail_valid_i || retire_take),
      .push_ready_o(push_ready),
      .push_data_i (erase_fail_valid_i ?
                        fail_t'{job: erase_fail_job_i, sb: erase_fail_sb_i, die: erase_fail_die_i,
                                planes: erase_fail_planes_i, retire: 1'b0} :
                        fail_t'{job: '0, sb: retire_i.sb, die: retire_i.die,
                                planes: NumPlanes'(1) << retire_i.plane, retire: 1'b1}),
      .pop_valid_o (head_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head),
      .count_o     (count)
  );

  assign pop = (state_q == FixIdle) && head_valid;
  assign row_sb_o = fix_q.sb;
  assign read_want_o = state_q == FixRead;
  assign write_want_o = state_q == FixWrite;
  assign reads_blocked_o = (state_q == FixData) || (state_q == FixResp);
  assign busy_o = head_valid || ((state_q != FixIdle) && (state_q != FixJournal));
  assign row_next_o = next_q;
  assign next_want = !next_q && next_valid_i && ({1'b0, fix_q.sb} < next_blocks_i);
  assign row_done = (state_q == FixNext) && !next_want;
  assign to_journal = !fix_q.retire && journal_en_i;
  assign fix_done_o = !fix_q.retire && ((row_done && !to_journal) ||
                                        ((state_q == FixJournal) && jrnl_ready_i && jrnl_last));
  assign fix_done_job_o = fix_q.job;

  // Journal records, lowest failed plane first
  always_comb begin
    jrnl_plane = '0;
    for (int p = NumPlanes - 1; p >= 0; p--) begin
      if (jrnl_left_q[p]) jrnl_plane = PlaneWidth'(p);
    end
  end

  assign jrnl_last = (jrnl_left_q & ~(NumPlanes'(1) << jrnl_plane)) == '0;
  assign jrnl_valid_o = state_q == FixJournal;
  assign jrnl_o = '{sb: fix_q.sb, die: fix_q.die, plane: jrnl_plane, page: '0};

  // Write data follows its request out of the request register
  assign dram_w_valid_o = (state_q == FixData) && !write_request_out_i;
  assign dram_w_o = '{data: row_q, strb: '1, last: 1'b1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FixIdle;
      fix_q       <= '0;
      row_q       <= '0;
      next_q      <= 1'b0;
      jrnl_left_q <= '0;
    end else begin
      unique case (state_q)
        FixIdle: begin
          if (head_valid) begin
            fix_q   <= head;
            state_q <= FixRead;
          end
        end
        FixRead: if (read_fire_i) state_q <= FixReadWait;
        FixReadWait: begin
          if (read_data_valid_i) begin
            row_q   <= read_data_i.data | (bad_mask_t'(fix_q.planes) << (fix_q.die * NumPlanes));
            state_q <= FixWrite;
          end
        end
        FixWrite: if (write_fire_i) state_q <= FixData;
        FixData:  if (dram_w_valid_o && dram_w_ready_i) state_q <= FixResp;
        FixResp: if (dram_b_valid_i) state_q <= FixNext;

        // We look for a moved table a cycle after the running row is answered, so an answer that comes in the
        // cycle of the FORMAT write still counts as in flight
        FixNext: begin
          if (next_want) begin
            next_q  <= 1'b1;
            state_q <= FixRead;
          end else begin
            next_q      <= 1'b0;
            state_q     <= to_journal ? FixJournal : FixIdle;
            jrnl_left_q <= fix_q.planes;
          end
        end
        FixJournal: begin
          if (jrnl_ready_i) begin
            jrnl_left_q[jrnl_plane] <= 1'b0;
            if (jrnl_last) state_q <= FixIdle;
          end
        end
        default:  state_q <= FixIdle;
      endcase
    end
  end

  // Retirement exception
  logic retired_done;
  logic pend_q;
  exc_t exc_q;

  assign retired_done = row_done && fix_q.retire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
      exc_q  <= '0;
    end else if (retired_done) begin
      pend_q <= 1'b1;
      exc_q  <= '{code: ExcRetired, info: {4'b0000, fix_q.planes, fix_q.die, 2'b00, fix_q.sb}};
    end else if (!lane_busy_i) begin
      pend_q <= 1'b0;
    end
  end

  assign exc_valid_o = pend_q && !lane_busy_i;
  assign exc_o = exc_q;

  logic unused_read;
  assign unused_read = ^{read_data_i.id, read_data_i.resp, read_data_i.last, retire_i.page};

  // Checks
  `HSW_ASSERT(FailQueueNoOverflow, erase_fail_valid_i |-> push_ready)
  `HSW_ASSERT(RetiredExceptionTaken, retired_done |-> !pend_q)
  `HSW_ASSERT(WriteResponseExpected, dram_b_valid_i |-> state_q == FixResp)
  `HSW_ASSERT(NextOnlyWhileDraining, next_q |-> next_valid_i)
  `HSW_ASSERT(ReadWanted, read_fire_i |-> read_want_o)
  `HSW_ASSERT(WriteWanted, write_fire_i |-> write_want_o)
  `HSW_ASSERT(JournalHasPlane, jrnl_valid_o |-> jrnl_left_q != '0)
  `HSW_ASSERT(JournalOnlyErase, jrnl_valid_o |-> !fix_q.retire)
  `HSW_ASSERT_HANDSHAKE(JournalHandshake, jrnl_valid_o, jrnl_ready_i, jrnl_o)

endmodule
