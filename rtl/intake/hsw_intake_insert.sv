// Insertion pipeline of the command table: range arithmetic, compare with older entries, dependency vector
//
// A new command's LBA range is formed in I1, compared in I2 with every older entry that has not yet executed at
// the map, and handed back in I3 as the dependency vector to install. Two trims never depend on each other, and
// an entry that leaves the table while the command is in the pipeline drops out of its older set.
module hsw_intake_insert
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input lba_t lba_count_i,

    // New command
    input logic                            accept_i,
    input logic     [      CmdIdWidth-1:0] slot_i,
    input host_op_e                        op_in_i,
    input lba_t                            lba_in_i,
    input logic     [      CountWidth-1:0] count_in_i,
    input logic                            credit_ok_i,

    // Table
    input logic     [CmdSlots-1:0] in_use_i,
    input logic     [CmdSlots-1:0] pending_i,
    input host_op_e [CmdSlots-1:0] op_i,
    input lba_t     [CmdSlots-1:0] lba_i,
    input lba_t     [CmdSlots-1:0] last_i,

    // I2: the entry's last LBA
    output logic                  last_valid_o,
    output logic [CmdIdWidth-1:0] last_slot_o,
    output lba_t                  last_o,

    // I3: the command's check and dependency vector
    output logic                  done_valid_o,
    output logic [CmdIdWidth-1:0] done_slot_o,
    output logic                  done_ok_o,
    output logic [  CmdSlots-1:0] done_match_o
);

  `include "hsw_assert.svh"

  localparam int unsigned Slots = CmdSlots;

  typedef logic [CmdIdWidth-1:0] slot_t;
  typedef logic [Slots-1:0] slot_vec_t;

  slot_vec_t in_use;
  assign in_use = in_use_i;

  logic                       i1_valid_q;
  slot_t                      i1_slot_q;
  host_op_e                   i1_op_q;
  lba_t                       i1_lba_q;
  logic      [CountWidth-1:0] i1_count_q;
  logic                       i1_credit_q;
  slot_vec_t                  i1_older_q;

  logic                       i2_valid_q;
  slot_t                      i2_slot_q;
  host_op_e                   i2_op_q;
  lba_t                       i2_lba_q;
  lba_t                       i2_last_q;
  logic                       i2_count_zero_q;
  logic      [    LbaWidth:0] i2_end_q;
  logic                       i2_rw_ok_q;
  slot_vec_t                  i2_older_q;

  logic                       i3_valid_q;
  slot_t                      i3_slot_q;
  logic                       i3_ok_q;
  slot_vec_t                  i3_match_q;

  logic      [    LbaWidth:0] i1_end;
  logic                       i2_cmd_ok;
  slot_vec_t                  i2_match;
  assign i1_end = {1'b0, i1_lba_q} + {1'b0, i1_count_q} - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i1_valid_q      <= 1'b0;
      i1_slot_q       <= '0;
      i1_op_q         <= HostRead;
      i1_lba_q        <= '0;
      i1_count_q      <= '0;
      i1_credit_q     <= 1'b0;
      i1_older_q      <= '0;
      i2_valid_q      <= 1'b0;
      i2_slot_q       <= '0;
      i2_op_q         <= HostRead;
      i2_lba_q        <= '0;
      i2_last_q       <= '0;
      i2_count_zero_q <= 1'b0;
      i2_end_q        <= '0;
      i2_rw_ok_q      <= 1'b0;
      i2_older_q      <= '0;
      i3_valid_q      <= 1'b0;
      i3_slot_q       <= '0;
      i3_ok_q         <= 1'b0;
      i3_match_q      <= '0;
    end else begin
      i1_valid_q <= accept_i && (op_in_i != HostFlush);
      if (accept_i) begin
        i1_slot_q   <= slot_i;
        i1_op_q     <= op_in_i;
        i1_lba_q    <= lba_in_i;
        i1_count_q  <= count_in_i;
        i1_credit_q <= credit_ok_i;
        i1_older_q  <= in_use;
      end

      i2_valid_q <= i1_valid_q;
      if (i1_valid_q) begin
        i2_slot_q       <= i1_slot_q;
        i2_op_q         <= i1_op_q;
        i2_lba_q        <= i1_lba_q;
        i2_last_q       <= (i1_op_q == HostTrim) ? i1_end[LbaWidth-1:0] : i1_lba_q;
        i2_count_zero_q <= i1_count_q == '0;
        i2_end_q        <= i1_end;
        i2_rw_ok_q      <= (i1_lba_q < lba_count_i) && i1_credit_q;
        i2_older_q      <= i1_older_q & in_use;
      end else begin
        i2_older_q <= i2_older_q & in_use;
      end

      i3_valid_q <= i2_valid_q;
      if (i2_valid_q) begin
        i3_slot_q  <= i2_slot_q;
        i3_ok_q    <= i2_cmd_ok;
        i3_match_q <= i2_match & i2_older_q & in_use;
      end
    end
  end

  // I2: range check and overlap with every older entry still pending
  always_comb begin
    if (i2_op_q == HostTrim) begin
      i2_cmd_ok = !i2_count_zero_q && (i2_end_q < {1'b0, lba_count_i});
    end else begin
      i2_cmd_ok = i2_rw_ok_q;
    end
    for (int j = 0; j < Slots; j++) begin
      i2_match[j] = pending_i[j] && !((op_i[j] == HostTrim) && (i2_op_q == HostTrim)) &&
                    (lba_i[j] <= i2_last_q) && (i2_lba_q <= last_i[j]);
    end
  end

  assign last_valid_o = i2_valid_q;
  assign last_slot_o  = i2_slot_q;
  assign last_o       = i2_last_q;
  assign done_valid_o = i3_valid_q;
  assign done_slot_o  = i3_slot_q;
  assign done_ok_o    = i3_ok_q;
  assign done_match_o = i3_match_q;

  `HSW_ASSERT(NoSelfDependency, i3_valid_q |-> !i3_match_q[i3_slot_q])

endmodule
