// Journal of trims, uncorrectable marks, retirements and erases
//
// Records arrive with their sequence numbers already taken, at most one per cycle, and wait in a 16-entry FIFO. A
// write engine copies them in bursts into the open 4 KiB unit of a DRAM ring, and a unit that is full, or that must
// go out early for a flush, the erase barrier or a checkpoint, is filled up with empty records and handed to the
// system stream. Up to 32 units are tracked from open to programmed, enough for two system die-pages. The durability cap is the sequence of the
// oldest record whose unit is not programmed yet, and it covers a record from the cycle the record arrives.
module hsw_journal
  import hsw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic format_i,
    input seq_t seq_cur_i,

    // Records
    input  logic        trim_rec_valid_i,
    input  trim_rec_t   trim_rec_i,
    input  logic        unc_rec_valid_i,
    input  unc_rec_t    unc_rec_i,
    input  logic        retire_valid_i,
    output logic        retire_ready_o,
    input  retire_rec_t retire_i,
    input  logic        erase_rec_valid_i,
    output logic        erase_rec_ready_o,
    input  erase_rec_t  erase_rec_i,
    output logic        room_o,

    // Early hand-over requests
    input logic flush_req_i,
    input logic barrier_req_i,
    input logic ckpt_req_i,

    // System stream
    output logic          sys_req_valid_o,
    input  logic          sys_req_ready_i,
    output sys_unit_req_t sys_req_o,
    input  logic          sys_cpl_valid_i,
    input  sys_unit_cpl_t sys_cpl_i,

    // Durability cap
    output logic cap_valid_o,
    output seq_t cap_seq_o,
    output logic cap_own_seq_o,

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

  localparam int unsigned UnitRecords = 128;
  localparam int unsigned WordWidth = $clog2(UnitRecords) + 1;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth) + 1;
  // Records that can still arrive once room falls: one a cycle in the two cycles room lags the count, and the two
  // uncorrectable CAS ops the map engine may have admitted. Four would do; one more is kept as margin.
  localparam int unsigned RoomSlack = 5;
  localparam int unsigned BurstMax = 16;
  localparam int unsigned BurstEnough = 4;
  localparam int unsigned AgeLimit = 64;
  localparam int unsigned AgeWidth = $clog2(AgeLimit + 1);
  localparam int unsigned Entries = 32;
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned PtrWidth = EntryWidth + 1;
  localparam int unsigned PendWidth = 8;
  localparam int unsigned UnitShift = 12;
  localparam int unsigned WordShift = 5;

  typedef enum logic [2:0] {
    StoredTrim   = 3'd1,
    StoredUncorr = 3'd2,
    StoredRetire = 3'd3,
    StoredErase  = 3'd4
  } stored_type_e;

  typedef struct packed {
    stored_type_e rtype;
    logic [31:0]  a;
    logic [31:0]  b;
    logic [31:0]  c;
    seq_t         seq;
  } stored_t;

  typedef enum logic [2:0] {
    EntFree,
    EntFill,
    EntClose,
    EntReady,
    EntHanded,
    EntDone
  } ent_state_e;

  typedef enum logic [1:0] {
    WrIdle,
    WrReq,
    WrData
  } wr_state_e;

  typedef logic [EntryWidth-1:0] entry_t;

  // Trims and uncorrectable marks take a sequence of their own. Retirements and erases borrow the next one, which no
  // owner has taken yet, so they always go ahead of every record that owns the same sequence.
  function automatic logic own_seq(stored_type_e rtype);
    return rtype inside {StoredTrim, StoredUncorr};
  endfunction

  logic journal_on;
  assign journal_on = cfg_i.journal_units != '0;

  // ---------------------------------------------------------------------------
  // Intake of records

  logic push;
  logic retire_take;
  logic erase_take;
  stored_t push_data;
  logic rec_valid;
  logic rec_pop;
  stored_t rec_head;
  logic [FifoCountWidth-1:0] rec_count;
  logic push_ready;
  logic room_q;

  assign retire_ready_o = room_q && !trim_rec_valid_i && !unc_rec_valid_i && !format_i;
  assign retire_take = retire_valid_i && retire_ready_o;
  // Erase records go last, since the superblock manager waits for them anyway. With the journal off they are dropped.
  assign erase_rec_ready_o = room_q && !trim_rec_valid_i && !unc_rec_valid_i && !retire_valid_i && !format_i;
  assign erase_take = erase_rec_valid_i && erase_rec_ready_o;
  assign push = journal_on && (trim_rec_valid_i || unc_rec_valid_i || retire_take || erase_take);

  // Retirements and erases have no sequence of their own and are placed just after the last one taken
  always_comb begin
    push_data = '0;
    if (trim_rec_valid_i) begin
      push_data.rtype = StoredTrim;
      push_data.a     = trim_rec_i.lba;
      push_data.b     = trim_rec_i.count;
      push_data.seq   = trim_rec_i.seq;
    end else if (unc_rec_valid_i) begin
      push_data.rtype = StoredUncorr;
      push_data.a     = unc_rec_i.lba;
      push_data.seq   = unc_rec_i.seq;
    end else if (retire_valid_i) begin
      push_data.rtype = StoredRetire;
      push_data.a     = 32'(retire_i.sb);
      push_data.b     = 32'({retire_i.die, retire_i.plane});
      push_data.c     = 32'(retire_i.page);
      push_data.seq   = seq_cur_i + 1'b1;
    end else begin
      push_data.rtype = StoredErase;
      push_data.a     = 32'(erase_rec_i.sb);
      push_data.b     = 32'(erase_rec_i.count);
      push_data.seq   = seq_cur_i + 1'b1;
    end
  end

  hsw_fifo #(
      .Width($bits(stored_t)),
      .Depth(FifoDepth)
  ) u_records (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (format_i),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (rec_valid),
      .pop_ready_i (rec_pop),
      .pop_data_o  (rec_head),
      .count_o     (rec_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else begin
      room_q <= !journal_on || (32'(rec_count) + RoomSlack <= FifoDepth);
    end
  end

  assign room_o = room_q;

  // ---------------------------------------------------------------------------
  // Unit table, oldest at head, the open unit last

  ent_state_e ent_state_q[Entries];
  seq_t ent_first_q[Entries];
  seq_t ent_last_q[Entries];
  logic [Entries-1:0] ent_has_q;
  logic [Entries-1:0] ent_first_own_q;
  logic [Entries-1:0] ent_early_q;
  logic [Entries-1:0] ent_flush_q;
  logic [WordWidth-1:0] ent_words_q[Entries];
  logic [PendWidth-1:0] ent_pend_q[Entries];
  logic [PtrWidth-1:0] head_q;
  logic [PtrWidth-1:0] tail_q;
  logic [CountWidth-1:0] next_serial_q;
  logic [CountWidth-1:0] next_slot_q;
  logic [CountWidth-1:0] head_serial_q;
  logic [CountWidth-1:0] head_slot_q;
  logic [CountWidth-1:0] fill_slot_q;

  logic [PtrWidth-1:0] used;
  entry_t head_idx;
  entry_t fill_idx;
  logic fill_valid;
  logic open_unit;

  assign used = tail_q - head_q;
  assign head_idx = head_q[EntryWidth-1:0];
  assign fill_idx = entry_t'(tail_q - 1'b1);
  assign fill_valid = used != '0 && ent_state_q[fill_idx] == EntFill;
  assign open_unit = journal_on && !format_i && !fill_valid && 32'(used) < Entries &&
                     32'(used) < cfg_i.journal_units;

  // Age order over the table, for the hand-over pick and the cap
  entry_t age_idx[Entries];
  logic [Entries-1:0] age_live;
  for (genvar k = 0; k < Entries; k++) begin : g_age
    assign age_idx[k] = head_idx + entry_t'(k);
    assign age_live[k] = PtrWidth'(k) < used;
  end

  // ---------------------------------------------------------------------------
  // Early hand-over. One early unit is in flight at a time, so a flush that keeps waiting does not turn every new
  // record into a unit of its own. A unit handed without flush may sit in a part-filled system die-page, so while
  // the last such unit is not programmed a waiting flush sends an empty unit with flush behind it.

  logic early_asked;
  logic early_inflight;
  logic unflushed_q;
  entry_t unflushed_idx_q;
  logic unflushed;
  logic early_close;
  logic ring_full;

  assign early_asked = flush_req_i || barrier_req_i || ckpt_req_i;
  assign unflushed = unflushed_q && ent_state_q[unflushed_idx_q] == EntHanded;
  assign ring_full = 32'(used) >= Entries || 32'(used) >= cfg_i.journal_units;

  always_comb begin
    early_inflight = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (ent_state_q[i] inside {EntClose, EntReady, EntHanded} && ent_flush_q[i]) early_inflight = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write engine

  wr_state_e wr_state_q;
  logic wr_zero_q;
  entry_t wr_entry_q;
  logic [7:0] wr_len_q;
  logic [7:0] wr_beat_q;
  dram_addr_t wr_addr_q;
  logic [AgeWidth-1:0] age_q;

  logic [WordWidth-1:0] fill_space;
  logic [WordWidth-1:0] burst_records;
  logic [WordWidth-1:0] burst_zeros;
  logic start_records;
  logic start_zeros;
  logic start_burst;
  logic [WordWidth-1:0] burst_words;
  logic w_beat;

  assign fill_space = WordWidth'(UnitRecords) - ent_words_q[fill_idx];

  always_comb begin
    burst_records = WordWidth'(rec_count);
    if (burst_records > WordWidth'(BurstMax)) burst_records = WordWidth'(BurstMax);
    if (burst_records > fill_space) burst_records = fill_space;
    burst_zeros = (fill_space > WordWidth'(BurstMax)) ? WordWidth'(BurstMax) : fill_space;
  end

  assign early_close = wr_state_q == WrIdle && fill_valid && !ent_early_q[fill_idx] && early_asked &&
                       !early_inflight && (ent_words_q[fill_idx] != '0 || (!rec_valid && unflushed));

  assign start_records = wr_state_q == WrIdle && fill_valid && !ent_early_q[fill_idx] && !early_close &&
                         rec_valid && fill_space != '0 &&
                         (32'(rec_count) >= BurstEnough || 32'(age_q) >= AgeLimit || early_asked);
  assign start_zeros = wr_state_q == WrIdle && fill_valid && ent_early_q[fill_idx] && fill_space != '0;
  assign start_burst = start_records || start_zeros;
  assign burst_words = start_zeros ? burst_zeros : burst_records;

  assign w_beat = wr_state_q == WrData && dram_w_ready_i;
  assign rec_pop = w_beat && !wr_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q <= WrIdle;
      wr_zero_q  <= 1'b0;
      wr_entry_q <= '0;
      wr_len_q   <= '0;
      wr_beat_q  <= '0;
      wr_addr_q  <= '0;
      age_q      <= '0;
    end else if (format_i) begin
      wr_state_q <= WrIdle;
      age_q      <= '0;
    end else begin
      if (!rec_valid || start_records) age_q <= '0;
      else if (32'(age_q) < AgeLimit) age_q <= age_q + 1'b1;

      unique case (wr_state_q)
        WrIdle: begin
          if (start_burst) begin
            wr_state_q <= WrReq;
            wr_zero_q  <= start_zeros;
            wr_entry_q <= fill_idx;
            wr_len_q   <= 8'(burst_words - 1'b1);
            wr_beat_q  <= '0;
            wr_addr_q  <= cfg_i.journal_base +
                          (dram_addr_t'(fill_slot_q) << UnitShift) +
                          (dram_addr_t'(ent_words_q[fill_idx]) << WordShift);
          end
        end
        WrReq: begin
          if (dram_req_ready_i) wr_state_q <= WrData;
        end
        default: begin
          if (w_beat) begin
            wr_beat_q <= wr_beat_q + 1'b1;
            if (wr_beat_q == wr_len_q) wr_state_q <= WrIdle;
          end
        end
      endcase
    end
  end

  assign dram_req_valid_o = wr_state_q == WrReq;
  always_comb begin
    dram_req_o       = '0;
    dram_req_o.write = 1'b1;
    dram_req_o.addr  = wr_addr_q;
    dram_req_o.len   = wr_len_q;
    dram_req_o.id    = DramLocalIdWidth'(wr_entry_q);
  end

  // Record word
  jrnl_rec_t word;
  always_comb begin
    word       = '0;
    word.rtype = jrnl_type_e'(8'(rec_head.rtype));
    word.a     = rec_head.a;
    word.b     = rec_head.b;
    word.c     = rec_head.c;
    word.seq   = rec_head.seq;
    if (wr_zero_q) word = '0;
  end

  assign dram_w_valid_o = wr_state_q == WrData;
  assign dram_w_o.data = AxiDataWidth'(word);
  assign dram_w_o.strb = '1;
  assign dram_w_o.last = wr_beat_q == wr_len_q;

  // ---------------------------------------------------------------------------
  // Hand-over to the system stream

  logic hand_valid_q;
  entry_t hand_idx_q;
  logic hand_flush_q;
  logic [CountWidth-1:0] hand_serial_q;
  logic [CountWidth-1:0] hand_slot_q;
  logic hand_pick_valid;
  entry_t hand_pick;
  logic [CountWidth-1:0] pick_age;
  logic [CountWidth-1:0] pick_slot;
  logic cpl_mine;
  entry_t cpl_idx;

  always_comb begin
    hand_pick_valid = 1'b0;
    hand_pick = '0;
    for (int k = Entries - 1; k >= 0; k--) begin
      if (age_live[k] && ent_state_q[age_idx[k]] == EntReady) begin
        hand_pick_valid = 1'b1;
        hand_pick = age_idx[k];
      end
    end
  end

  // Serial and ring place follow from the head's and the unit's distance from the head
  assign pick_age = CountWidth'(entry_t'(hand_pick - head_idx));
  assign pick_slot = head_slot_q + pick_age;

  // Completions are registered first, because they leave the allocator late in the cycle
  logic   cpl_valid_q;
  logic   cpl_ok_q;
  entry_t cpl_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= sys_cpl_valid_i && sys_cpl_i.client == SysClientJournal;
    end
  end

  always_ff @(posedge clk_i) begin
    cpl_ok_q  <= sys_cpl_i.ok;
    cpl_tag_q <= entry_t'(sys_cpl_i.tag);
  end

  assign cpl_mine = cpl_valid_q;
  assign cpl_idx = cpl_tag_q;

  assign sys_req_valid_o = hand_valid_q;
  always_comb begin
    sys_req_o              = '0;
    sys_req_o.client       = SysClientJournal;
    sys_req_o.tag          = SysTagWidth'(hand_idx_q);
    sys_req_o.src          = cfg_i.journal_base + (dram_addr_t'(hand_slot_q) << UnitShift);
    sys_req_o.spare.stype  = SpareJournal;
    sys_req_o.spare.stream = StreamSys;
    sys_req_o.spare.lba    = hand_serial_q;
    sys_req_o.spare.seq    = ent_has_q[hand_idx_q] ? ent_last_q[hand_idx_q] : '0;
    sys_req_o.flush        = hand_flush_q;
  end

  // ---------------------------------------------------------------------------
  // Table updates

  logic b_mine;
  entry_t b_idx;
  assign b_mine = dram_b_valid_i;
  assign b_idx = entry_t'(dram_b_i.id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      next_serial_q <= '0;
      next_slot_q   <= '0;
      head_serial_q <= '0;
      head_slot_q   <= '0;
      fill_slot_q   <= '0;
      unflushed_q   <= 1'b0;
      unflushed_idx_q <= '0;
      hand_valid_q  <= 1'b0;
      hand_idx_q    <= '0;
      hand_flush_q  <= 1'b0;
      hand_serial_q <= '0;
      hand_slot_q   <= '0;
      ent_early_q   <= '0;
      ent_flush_q   <= '0;
      for (int i = 0; i < Entries; i++) begin
        ent_state_q[i]  <= EntFree;
        ent_first_q[i]  <= '0;
        ent_first_own_q[i] <= 1'b0;
        ent_last_q[i]   <= '0;
        ent_words_q[i]  <= '0;
        ent_pend_q[i]   <= '0;
      end
    end else if (format_i) begin
      head_q        <= '0;
      tail_q        <= '0;
      next_serial_q <= '0;
      next_slot_q   <= '0;
      head_serial_q <= '0;
      head_slot_q   <= '0;
      unflushed_q   <= 1'b0;
      hand_valid_q  <= 1'b0;
      ent_early_q   <= '0;
      ent_flush_q   <= '0;
      for (int i = 0; i < Entries; i++) begin
        ent_state_q[i] <= EntFree;
        ent_pend_q[i]  <= '0;
      end
    end else begin
      // Open the next unit
      if (open_unit) begin
        ent_state_q[tail_q[EntryWidth-1:0]]  <= EntFill;
        ent_early_q[tail_q[EntryWidth-1:0]]  <= 1'b0;
        ent_flush_q[tail_q[EntryWidth-1:0]]  <= 1'b0;
        ent_words_q[tail_q[EntryWidth-1:0]]  <= '0;
        fill_slot_q   <= next_slot_q;
        tail_q        <= tail_q + 1'b1;
        next_serial_q <= next_serial_q + 1'b1;
        next_slot_q   <= (next_slot_q + 1'b1 == cfg_i.journal_units) ? '0 : next_slot_q + 1'b1;
      end

      // Early close, and the words of each burst as its request goes
      if (early_close) begin
        ent_early_q[fill_idx] <= 1'b1;
        ent_flush_q[fill_idx] <= 1'b1;
      end
      if (start_burst) ent_words_q[fill_idx] <= ent_words_q[fill_idx] + burst_words;
      if (fill_valid && start_burst && burst_words == fill_space) ent_state_q[fill_idx] <= EntClose;

      // Records leave the FIFO in their W beats
      if (rec_pop) begin
        if (!ent_has_q[wr_entry_q]) begin
          ent_first_q[wr_entry_q]     <= rec_head.seq;
          ent_first_own_q[wr_entry_q] <= own_seq(rec_head.rtype);
        end
        ent_last_q[wr_entry_q] <= rec_head.seq;
      end

      // Write responses
      for (int i = 0; i < Entries; i++) begin
        logic up;
        logic down;
        up   = dram_req_valid_o && dram_req_ready_i && wr_entry_q == entry_t'(i);
        down = b_mine && b_idx == entry_t'(i);
        ent_pend_q[i] <= ent_pend_q[i] + PendWidth'(up) - PendWidth'(down);
      end

      // A closed unit is ready once its last burst has left and been answered
      for (int i = 0; i < Entries; i++) begin
        if (ent_state_q[i] == EntClose && ent_pend_q[i] == '0 &&
            !(wr_state_q != WrIdle && wr_entry_q == entry_t'(i))) begin
          ent_state_q[i] <= EntReady;
        end
      end

      // Hand-over. A full unit carries flush when someone waits at that moment, or when it takes the last place of
      // the ring, since no later unit could then carry one; a repeat always does.
      if (!hand_valid_q && hand_pick_valid) begin
        hand_valid_q <= 1'b1;
        hand_idx_q   <= hand_pick;
        hand_flush_q <= ent_flush_q[hand_pick] || early_asked || ring_full;
        hand_serial_q <= head_serial_q + pick_age;
        hand_slot_q <= (pick_slot >= cfg_i.journal_units) ? pick_slot - cfg_i.journal_units : pick_slot;
        ent_flush_q[hand_pick] <= ent_flush_q[hand_pick] || early_asked || ring_full;
      end
      if (hand_valid_q && sys_req_ready_i) begin
        hand_valid_q <= 1'b0;
        ent_state_q[hand_idx_q] <= EntHanded;
        unflushed_q <= !hand_flush_q;
        if (!hand_flush_q) unflushed_idx_q <= hand_idx_q;
      end

      // Completions, and the oldest programmed unit leaves the ring
      if (cpl_mine) begin
        if (cpl_ok_q) begin
          ent_state_q[cpl_idx] <= EntDone;
        end else begin
          ent_state_q[cpl_idx] <= EntReady;
          ent_flush_q[cpl_idx] <= 1'b1;
        end
      end
      if (used != '0 && ent_state_q[head_idx] == EntDone) begin
        ent_state_q[head_idx] <= EntFree;
        head_q <= head_q + 1'b1;
        head_serial_q <= head_serial_q + 1'b1;
        head_slot_q <= (head_slot_q + 1'b1 == cfg_i.journal_units) ? '0 : head_slot_q + 1'b1;
      end
    end
  end

  // Whether a unit holds records is read only while the unit is live, and opening the unit clears it
  always_ff @(posedge clk_i) begin
    if (open_unit) ent_has_q[tail_q[EntryWidth-1:0]] <= 1'b0;
    if (rec_pop) ent_has_q[wr_entry_q] <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Durability cap: the first unprogrammed unit with records, else the FIFO head, else the record arriving now. A cap
  // on a record that owns its sequence tells the erase barrier that borrowed records of that sequence are programmed.

  always_comb begin
    cap_valid_o   = 1'b0;
    cap_seq_o     = '0;
    cap_own_seq_o = 1'b0;
    for (int k = Entries - 1; k >= 0; k--) begin
      if (age_live[k] && ent_has_q[age_idx[k]] && ent_state_q[age_idx[k]] != EntDone) begin
        cap_valid_o   = 1'b1;
        cap_seq_o     = ent_first_q[age_idx[k]];
        cap_own_seq_o = ent_first_own_q[age_idx[k]];
      end
    end
    if (!cap_valid_o && rec_valid) begin
      cap_valid_o   = 1'b1;
      cap_seq_o     = rec_head.seq;
      cap_own_seq_o = own_seq(rec_head.rtype);
    end
    if (!cap_valid_o && push) begin
      cap_valid_o   = 1'b1;
      cap_seq_o     = push_data.seq;
      cap_own_seq_o = own_seq(push_data.rtype);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks

  logic unused_inputs;
  assign unused_inputs = ^{dram_r_valid_i, dram_r_i, dram_b_i, sys_cpl_i};

  `HSW_ASSERT(NoPushWhenFull, push |-> push_ready)
  `HSW_ASSERT(OneRecordPerCycle, !(trim_rec_valid_i && unc_rec_valid_i))
  `HSW_ASSERT(WriteResponseOkay, dram_b_valid_i |-> dram_b_i.resp == 2'b00)
  `HSW_ASSERT(ResponseForOpenBurst, dram_b_valid_i |-> ent_pend_q[b_idx] != '0)
  `HSW_ASSERT(CompletionForHandedUnit, cpl_mine |-> ent_state_q[cpl_idx] == EntHanded)
  `HSW_ASSERT(PopFromFifo, rec_pop |-> rec_valid)
  `HSW_ASSERT(FormatWhenIdle, format_i |-> wr_state_q == WrIdle)
  `HSW_ASSERT(RecordsInSequence, push && rec_valid |-> push_data.seq >= rec_head.seq)
  `HSW_ASSERT_HANDSHAKE(SysReqHandshake, sys_req_valid_o, sys_req_ready_i, sys_req_o)
  `HSW_ASSERT_HANDSHAKE(DramReqHandshake, dram_req_valid_o, dram_req_ready_i, dram_req_o)
  `HSW_ASSERT_KNOWN(SysReqValidKnown, sys_req_valid_o)
  `HSW_ASSERT_KNOWN(CapValidKnown, cap_valid_o)
  `HSW_ASSERT_KNOWN(RoomKnown, room_o)

`ifndef SYNTHESIS
  // Last sequence pushed by a record that owns it
  logic owned_pushed_q;
  seq_t owned_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_pushed_q <= 1'b0;
      owned_last_q   <= '0;
    end else if (format_i) begin
      owned_pushed_q <= 1'b0;
    end else if (push && own_seq(push_data.rtype)) begin
      owned_pushed_q <= 1'b1;
      owned_last_q   <= push_data.seq;
    end
  end

  `HSW_ASSERT(BorrowedAheadOfOwner,
              push && !own_seq(push_data.rtype) |-> !owned_pushed_q || push_data.seq > owned_last_q)
`endif

endmodule
