// Placement of every superblock after the recount
//
// We stream the checkpoint's superblock table image beside the link RAM and the page-0 flags, and load each
// superblock into the superblock table. A superblock opened since its last erase is loaded closed; a data one also
// gets a close event to the validity tracker, which answers with its recounted count to the victim selector. One
// never opened is free if page 0 reads erased and is queued for erase otherwise. The merge has already written the
// count of every journaled erase into the image, so both take the image's count, and the superblock manager raises
// it for the erase.
module hsw_rebuild_place
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               start_i,
    input  logic [SbIdWidth:0] blocks_i,
    input  dram_addr_t         table_base_i,
    input  seq_t               close_seq_i,
    output logic               busy_o,
    output logic               done_o,

    // Link RAM and page-0 flags, read together
    output logic     link_rd_valid_o,
    output sb_id_t   link_rd_sb_o,
    input  sb_link_t link_rd_data_i,
    input  logic     dirty_i,

    // Superblock table load port
    output logic      load_valid_o,
    input  logic      load_ready_i,
    output sb_entry_t load_o,
    output sb_load_e  load_place_o,

    // Close events to the validity tracker, held in recount
    output logic          close_valid_o,
    output sb_close_evt_t close_o,

    // DRAM reads of the table image
    output logic      dram_req_valid_o,
    input  logic      dram_req_ready_i,
    output dram_req_t dram_req_o,
    input  logic      dram_r_valid_i,
    input  axi_r_t    dram_r_i
);

  `include "hsw_assert.svh"

  typedef enum logic [2:0] {
    PlIdle,
    PlReq,
    PlWait,
    PlRead,
    PlDecide,
    PlLoad,
    PlDone
  } place_e;

  place_e state_q;
  sb_id_t sb_q;
  logic [AxiDataWidth-1:0] word_q;
  sb_link_t link_q;
  logic dirty_q;

  // One superblock at a time: table word, then link entry, then one load. This step is short next to the scans.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= PlIdle;
      sb_q          <= '0;
      word_q        <= '0;
      link_q        <= '0;
      dirty_q       <= 1'b0;
      load_valid_o  <= 1'b0;
      load_o        <= '0;
      load_place_o  <= SbLoadKeep;
      close_valid_o <= 1'b0;
      close_o       <= '0;
    end else begin
      close_valid_o <= 1'b0;
      unique case (state_q)
        PlIdle: begin
          if (start_i) begin
            sb_q    <= '0;
            state_q <= (blocks_i == '0) ? PlDone : PlReq;
          end
        end

        PlReq: begin
          if (dram_req_ready_i) state_q <= PlWait;
        end

        PlWait: begin
          if (dram_r_valid_i) begin
            word_q  <= dram_r_i.data;
            state_q <= PlRead;
          end
        end

        PlRead: state_q <= PlDecide;

        PlDecide: begin
          link_q       <= link_rd_data_i;
          dirty_q      <= dirty_i;
          load_valid_o <= 1'b1;
          load_o       <= '0;
          load_o.sb    <= sb_q;
          load_o.erase_count <= word_q[31:16];
          load_place_o <= SbLoadKeep;
          if (sb_q < sb_id_t'(AnchorSuperblocks)) begin
            load_o.state <= SbReserved;
          end else if (sb_state_e'(word_q[2:0]) == SbRetired) begin
            load_o.state <= SbRetired;
          end else if (link_rd_data_i.valid) begin
            load_o.state       <= SbClosed;
            load_o.stream      <= link_rd_data_i.stream;
            load_o.erase_count <= link_rd_data_i.erase_count;
            load_o.open_seq    <= link_rd_data_i.open_seq;
            load_o.close_seq   <= close_seq_i;
          end else if (dirty_i) begin
            load_o.state <= SbClosed;
            load_place_o <= SbLoadErase;
          end else begin
            load_o.state <= SbFree;
            load_place_o <= SbLoadFree;
          end
          state_q <= PlLoad;
        end

        PlLoad: begin
          if (load_ready_i) begin
            load_valid_o <= 1'b0;
            // A data superblock's count goes to the victim selector through the tracker
            if ((sb_q >= sb_id_t'(AnchorSuperblocks)) && link_q.valid && (link_q.stream != StreamSys) &&
                (sb_state_e'(word_q[2:0]) != SbRetired)) begin
              close_valid_o  <= 1'b1;
              close_o.sb     <= sb_q;
              close_o.seq    <= close_seq_i;
              close_o.stream <= link_q.stream;
            end
            if ((SbIdWidth + 1)'(sb_q) + 1'b1 == blocks_i) begin
              state_q <= PlDone;
            end else begin
              sb_q    <= sb_q + 1'b1;
              state_q <= PlReq;
            end
          end
        end

        PlDone: state_q <= PlIdle;

        default: state_q <= PlIdle;
      endcase
    end
  end

  always_comb begin
    dram_req_o      = '0;
    dram_req_o.addr = table_base_i + (dram_addr_t'(sb_q) << SbtWordShift);
  end

  assign dram_req_valid_o = state_q == PlReq;
  assign link_rd_valid_o  = state_q == PlRead;
  assign link_rd_sb_o     = sb_q;
  assign busy_o           = state_q != PlIdle;
  assign done_o           = state_q == PlDone;

  logic unused_place;
  assign unused_place = ^{dram_r_i.id, dram_r_i.resp, dram_r_i.last, word_q[255:32], word_q[15:3], dirty_q, link_q};

  `HSW_ASSERT_HANDSHAKE(LoadHandshake, load_valid_o, load_ready_i, {load_o, load_place_o})
  `HSW_ASSERT(AnchorsNeverErased, load_valid_o && (load_o.sb < sb_id_t'(AnchorSuperblocks)) |->
                                  load_place_o == SbLoadKeep)

endmodule
