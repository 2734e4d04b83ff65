// Testbench of hsw_flash_sched: random ops against per-channel die models with busy times and erase suspend
module tb_hsw_flash_sched;
  import hsw_pkg::*;

  localparam int MaxCycles = 400000;
  localparam int StreakLimit = 64;
  localparam int StreakSlack = 4;
  // Ops of one die reach its table within a few cycles of their port handshake when only that die is driven
  localparam int EscapeSkew = 8;
  localparam int BankLimit = 28;
  localparam logic [31:0] GcBufBase = 32'h0001_2000;

  typedef struct {
    int kind;  // 0 host read, 1 gc read, 2 host program, 3 gc program, 4 erase, 5 to 7 system read, program, erase
    int die;
    int block;
    int page;
    logic [15:0] unit_mask;
    logic [3:0] plane_mask;
    int tag;  // cmd_id, gc_id or stage_id
    logic [15:0][8:0] buf_idx;
    logic [31:0] handle;
    logic [39:0] dram_base;
    bit spare_only;
    spare_t spare;
    int accepted_at;
    int overtakes;
    int gc_starts;  // GC programs started on the die since the read was accepted
    int gc_behind;  // the same, plus a GC program running on the die at acceptance
  } op_t;

  typedef struct {
    logic last;
    logic [FopStsUnitWidth-1:0] data;
  } sts_beat_t;

  typedef struct {
    int slot;  // die in channel
    bit suspend;  // finishes the read slot
    sts_beat_t beats[$];
  } sts_pkt_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  logic hrd_valid;
  logic hrd_ready;
  host_read_req_t hrd;
  logic hrd_cpl_valid;
  host_read_cpl_t hrd_cpl;
  logic gcr_valid;
  logic gcr_ready;
  gc_read_req_t gcr;
  logic gcr_beat_valid;
  gc_read_beat_t gcr_beat;
  logic prog_valid;
  logic prog_ready;
  prog_req_t prog;
  logic prog_cpl_valid;
  prog_cpl_t prog_cpl;
  logic erase_valid;
  logic erase_ready;
  erase_req_t erase;
  logic erase_cpl_valid;
  erase_cpl_t erase_cpl;
  logic [NumChannels-1:0] stg_rd_valid;
  logic [NumChannels-1:0][StageIdWidth-1:0] stg_rd_id;
  logic [NumChannels-1:0][3:0] stg_rd_unit;
  fop_unit_t [NumChannels-1:0] stg_rd_data;
  logic [NumChannels-1:0] fop_req_valid;
  logic [NumChannels-1:0] fop_req_ready;
  fop_req_beat_t [NumChannels-1:0] fop_req;
  logic [NumChannels-1:0] fop_sts_valid;
  logic [NumChannels-1:0] fop_sts_ready;
  fop_sts_beat_t [NumChannels-1:0] fop_sts;
  logic sysop_valid;
  logic sysop_ready;
  sysop_req_t sysop;
  logic sysop_beat_valid;
  logic sysop_beat_ready;
  logic sysop_beat_ready_q;
  sysop_beat_t sysop_beat;

  hsw_flash_sched dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .hrd_valid_i      (hrd_valid),
      .hrd_ready_o      (hrd_ready),
      .hrd_i            (hrd),
      .hrd_cpl_valid_o  (hrd_cpl_valid),
      .hrd_cpl_o        (hrd_cpl),
      .gcr_valid_i      (gcr_valid),
      .gcr_ready_o      (gcr_ready),
      .gcr_i            (gcr),
      .gcr_beat_valid_o (gcr_beat_valid),
      .gcr_beat_o       (gcr_beat),
      .prog_valid_i     (prog_valid),
      .prog_ready_o     (prog_ready),
      .prog_i           (prog),
      .prog_cpl_valid_o (prog_cpl_valid),
      .prog_cpl_o       (prog_cpl),
      .erase_valid_i    (erase_valid),
      .erase_ready_o    (erase_ready),
      .erase_i          (erase),
      .erase_cpl_valid_o(erase_cpl_valid),
      .erase_cpl_o      (erase_cpl),
      .sysop_valid_i    (sysop_valid),
      .sysop_ready_o    (sysop_ready),
      .sysop_i          (sysop),
      .sysop_beat_valid_o(sysop_beat_valid),
      .sysop_beat_ready_i(sysop_beat_ready),
      .sysop_beat_o     (sysop_beat),
      .stg_rd_valid_o   (stg_rd_valid),
      .stg_rd_id_o      (stg_rd_id),
      .stg_rd_unit_o    (stg_rd_unit),
      .stg_rd_data_i    (stg_rd_data),
      .fop_req_valid_o  (fop_req_valid),
      .fop_req_ready_i  (fop_req_ready),
      .fop_req_o        (fop_req),
      .fop_sts_valid_i  (fop_sts_valid),
      .fop_sts_ready_o  (fop_sts_ready),
      .fop_sts_i        (fop_sts)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int cycle;
  int errors;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Stimulus settings, changed per phase
  int read_pct;
  int gcr_pct;
  int prog_pct;
  int erase_pct;
  int sys_pct;
  int die_lo;
  int die_hi;
  int req_ready_pct;
  int sts_valid_pct;
  int read_busy_max;
  int prog_busy_max;
  int erase_busy_max;
  bit stimulus_on;
  bit enforce_bank_limit;
  bit check_escape_age;

  // ---------------------------------------------------------------------------
  // Bench state
  op_t hrd_q[$];
  op_t gcr_q[$];
  op_t prog_q[$];
  op_t erase_q[$];
  op_t sys_q[$];
  op_t sys_wait[NumDies][$];  // system op accepted, not yet sent
  int sys_overtakes[NumDies];
  bit sys_tag_used[64];
  sysop_beat_t exp_sys[64][$];
  int sys_running;
  int max_sys_running;
  int stat_sys;
  int stat_sys_pad;
  bit sys_spread;  // give each new system op a die with none outstanding, as rebuild does
  bit sys_die_out[NumDies];
  int sys_tag_die[64];
  int sys_next_die;

  op_t read_wait[NumDies][$];  // host reads accepted, not yet sent
  op_t table_wait[NumDies][4][$];  // by class: gc read, host prog, gc prog, erase
  int nonread_pending[NumDies];
  int reads_since_nonread[NumDies];
  int read_streak[NumDies];
  int max_streak;
  int table_outstanding[NumChannels];

  bit cmd_used[64];
  bit gc_used[32];
  bit stage_used[512];
  int next_page[NumDies][4];
  int last_page[NumDies][4];
  int erase_block_serial;

  // Expected completions
  logic [2:0] exp_hrd_result[64];
  spare_t exp_hrd_spare[64];
  bit exp_hrd_valid[64];
  gc_read_beat_t exp_gcr[32][$];
  bit exp_prog_valid[512];
  prog_cpl_t exp_prog[512];
  erase_cpl_t exp_erase[$];

  int submitted;
  int completed;
  int suspends;
  int starved_releases;
  int starved_gc_releases;
  int escape_age_compares;
  int max_gc_behind;
  int reads_behind_gc;
  int max_read_queue;
  bit gc_prog_only;
  bit host_prog_only;
  int escape_gcr_first;
  int stat_reads;
  int stat_gcr;
  int stat_prog;
  int stat_erase;

  // Die of each GC read and program, for the bank limit
  int gcr_die[32];
  int stage_die[512];
  function automatic int gcr_done_die(int id);
    return gcr_die[id];
  endfunction

  // Die model state per channel and slot
  int main_state[NumChannels][DiesPerChannel];  // 0 idle, 1 busy, 2 reporting
  int main_until[NumChannels][DiesPerChannel];
  int main_kind[NumChannels][DiesPerChannel];
  sts_pkt_t main_pkt[NumChannels][DiesPerChannel];
  int sus_state[NumChannels][DiesPerChannel];
  int sus_until[NumChannels][DiesPerChannel];
  sts_pkt_t sus_pkt[NumChannels][DiesPerChannel];
  sts_pkt_t sts_out[NumChannels][$];
  fop_req_beat_t req_beats[NumChannels][$];
  bit op_id_busy[NumChannels][256];

  function automatic int kind_class(int kind);
    return kind - 1;
  endfunction

  function automatic int die_of(int c, int slot);
    return slot * NumChannels + c;
  endfunction

  function automatic logic [3:0] planes_of(logic [15:0] mask);
    logic [3:0] p;
    for (int i = 0; i < 4; i++) p[i] = |mask[i*4+:4];
    return p;
  endfunction

  function automatic spare_t random_spare();
    spare_t s;
    s.stype = spare_type_e'($urandom_range(0, 5));
    s.stream = stream_e'($urandom_range(0, 3));
    s.flags = 3'($urandom);
    s.aux = 24'($urandom);
    s.lba = $urandom;
    s.seq = {$urandom, $urandom};
    return s;
  endfunction

  function automatic fop_unit_t stage_data(int stage, int unit);
    fop_unit_t u;
    u.data_ref.kind = DataRefDram;
    u.data_ref.addr = 40'((stage << 4) | unit);
    u.spare = '0;
    u.spare.lba = 32'hA000_0000 | 32'((stage << 4) | unit);
    return u;
  endfunction

  function automatic data_ref_t unit_ref(fop_req_beat_t beat);
    fop_unit_t u;
    u = fop_unit_t'(beat.data);
    return u.data_ref;
  endfunction

  task automatic fail(string msg);
    $error("[%0d] %s", cycle, msg);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Op generation

  function automatic int pick_die();
    return $urandom_range(die_lo, die_hi);
  endfunction

  // System op: a read (spare only or into DRAM), a program or an erase at an explicit address
  task automatic make_sys_op(int d);
    op_t op;
    int id;
    int roll;
    id = -1;
    for (int i = 0; i < 64; i++) if (!sys_tag_used[i] && id < 0) id = i;
    if (id < 0) return;
    if (sys_spread) begin
      int found;
      found = -1;
      for (int i = 0; i < NumDies && found < 0; i++) begin
        if (!sys_die_out[(sys_next_die+i)%NumDies]) found = (sys_next_die + i) % NumDies;
      end
      if (found < 0) return;
      d = found;
      sys_next_die = (found + 1) % NumDies;
    end
    sys_tag_used[id] = 1;
    sys_die_out[d] = 1;
    sys_tag_die[id] = d;
    op = '{default: 0, spare: spare_t'(0)};
    op.die = d;
    op.tag = id;
    roll = $urandom_range(0, 99);
    op.kind = (roll < 65) ? 5 : (roll < 85) ? 6 : 7;
    op.block = $urandom_range(0, 4095);
    op.page = $urandom_range(0, 1023);
    op.unit_mask = (op.kind == 7) ? 16'h0 : ($urandom_range(0, 3) == 0) ? 16'(1 << $urandom_range(0, 15)) :
                                                                          16'($urandom_range(1, 65535));
    op.plane_mask = (op.kind == 7) ? 4'($urandom_range(1, 15)) : 4'($urandom);
    op.dram_base = {$urandom, 8'h00} & ~40'hFFF;
    op.spare_only = (op.kind == 5) && ($urandom_range(0, 1) == 1);
    op.spare = random_spare();
    sys_q.push_back(op);
  endtask

  task automatic make_op();
    int  roll;
    int  d;
    op_t op;
    roll = $urandom_range(0, 99);
    d = pick_die();
    if (sys_pct > 0 && $urandom_range(0, 99) < sys_pct) begin
      make_sys_op(d);
      return;
    end
    op = '{default: 0, spare: spare_t'(0)};
    op.die = d;
    if (roll < read_pct) begin
      int id;
      id = -1;
      for (int i = 0; i < 64; i++) if (!cmd_used[i] && id < 0) id = i;
      if (id < 0) return;
      cmd_used[id] = 1;
      op.kind = 0;
      op.tag = id;
      op.block = $urandom_range(0, 4095);
      op.page = $urandom_range(0, 1023);
      op.unit_mask = 16'(1 << $urandom_range(0, 15));
      op.handle = $urandom;
      hrd_q.push_back(op);
      return;
    end
    if (enforce_bank_limit && table_outstanding[d%NumChannels] >= BankLimit) return;
    if (roll < read_pct + gcr_pct) begin
      int id;
      id = -1;
      for (int i = 0; i < 32; i++) if (!gc_used[i] && id < 0) id = i;
      if (id < 0) return;
      gc_used[id] = 1;
      op.kind = 1;
      op.tag = id;
      op.block = $urandom_range(0, 4095);
      op.page = $urandom_range(0, 1023);
      op.unit_mask = 16'($urandom_range(1, 65535));
      for (int u = 0; u < 16; u++) op.buf_idx[u] = 9'($urandom);
      gcr_q.push_back(op);
    end else if (roll < read_pct + gcr_pct + prog_pct) begin
      int id;
      int stream;
      id = -1;
      for (int i = 0; i < 512; i++) if (!stage_used[i] && id < 0) id = i;
      if (id < 0) return;
      stage_used[id] = 1;
      stream = gc_prog_only ? $urandom_range(1, 2) : host_prog_only ? 0 : $urandom_range(0, 3);
      op.kind = (stream == 1 || stream == 2) ? 3 : 2;
      op.tag = id;
      op.block = 100 + stream;
      op.page = next_page[d][stream]++;
      op.unit_mask = 16'($urandom_range(1, 65535));
      op.plane_mask = planes_of(op.unit_mask);
      op.handle = 32'(stream);
      prog_q.push_back(op);
    end else if (roll < read_pct + gcr_pct + prog_pct + erase_pct) begin
      op.kind = 4;
      op.block = 1000 + (erase_block_serial++ % 3000);
      op.plane_mask = 4'($urandom_range(1, 15));
      erase_q.push_back(op);
    end else begin
      return;
    end
    table_outstanding[d%NumChannels]++;
  endtask

  // ---------------------------------------------------------------------------
  // Input port drivers

  task automatic note_accept(op_t op);
    op.accepted_at = cycle;
    op.overtakes   = 0;
    op.gc_starts   = 0;
    op.gc_behind   = 0;
    submitted++;
    if (op.kind == 0) begin
      int c;
      int slot;
      c = op.die % NumChannels;
      slot = op.die / NumChannels;
      // A read taken while a GC program runs on its die already waits behind that program
      if (main_state[c][slot] != 0 && main_kind[c][slot] == 3) op.gc_behind = 1;
      read_wait[op.die].push_back(op);
      if (read_wait[op.die].size() > max_read_queue) max_read_queue = read_wait[op.die].size();
    end else if (op.kind >= 5) begin
      if (sys_wait[op.die].size() != 0) fail($sformatf("second system op taken for die %0d", op.die));
      sys_wait[op.die].push_back(op);
      sys_overtakes[op.die] = 0;
      nonread_pending[op.die]++;
    end else begin
      table_wait[op.die][kind_class(op.kind)].push_back(op);
      nonread_pending[op.die]++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      hrd_valid   <= 1'b0;
      gcr_valid   <= 1'b0;
      prog_valid  <= 1'b0;
      erase_valid <= 1'b0;
      sysop_valid <= 1'b0;
    end else begin
      if (hrd_valid && hrd_ready) begin
        note_accept(hrd_q.pop_front());
      end
      if (gcr_valid && gcr_ready) begin
        note_accept(gcr_q.pop_front());
      end
      if (prog_valid && prog_ready) begin
        note_accept(prog_q.pop_front());
      end
      if (erase_valid && erase_ready) begin
        note_accept(erase_q.pop_front());
      end
      if (sysop_valid && sysop_ready) begin
        note_accept(sys_q.pop_front());
      end
      if (stimulus_on) begin
        repeat (2) make_op();
      end

      hrd_valid <= hrd_q.size() > 0;
      if (hrd_q.size() > 0) begin
        hrd.cmd_id <= 6'(hrd_q[0].tag);
        hrd.buf_handle <= hrd_q[0].handle;
        hrd.ppa <= {
          12'(hrd_q[0].block), 10'(hrd_q[0].page), 6'(hrd_q[0].die), 4'($clog2(hrd_q[0].unit_mask))
        };
      end
      gcr_valid <= gcr_q.size() > 0;
      if (gcr_q.size() > 0) begin
        gcr.die <= 6'(gcr_q[0].die);
        gcr.block <= 12'(gcr_q[0].block);
        gcr.page <= 10'(gcr_q[0].page);
        gcr.unit_mask <= gcr_q[0].unit_mask;
        gcr.buf_idx <= gcr_q[0].buf_idx;
        gcr.gc_id <= 5'(gcr_q[0].tag);
      end
      prog_valid <= prog_q.size() > 0;
      if (prog_q.size() > 0) begin
        prog.stream <= stream_e'(prog_q[0].handle[1:0]);
        prog.die <= 6'(prog_q[0].die);
        prog.plane_mask <= prog_q[0].plane_mask;
        prog.block <= 12'(prog_q[0].block);
        prog.page <= 10'(prog_q[0].page);
        prog.unit_mask <= prog_q[0].unit_mask;
        prog.stage_id <= 9'(prog_q[0].tag);
      end
      sysop_valid <= sys_q.size() > 0;
      if (sys_q.size() > 0) begin
        sysop.opcode <= (sys_q[0].kind == 5) ? FopRead : (sys_q[0].kind == 6) ? FopProgram : FopErase;
        sysop.die <= 6'(sys_q[0].die);
        sysop.plane_mask <= sys_q[0].plane_mask;
        sysop.block <= 12'(sys_q[0].block);
        sysop.page <= 10'(sys_q[0].page);
        sysop.unit_mask <= sys_q[0].unit_mask;
        sysop.dram_base <= sys_q[0].dram_base;
        sysop.spare_only <= sys_q[0].spare_only;
        sysop.spare <= sys_q[0].spare;
        sysop.tag <= 6'(sys_q[0].tag);
      end
      erase_valid <= erase_q.size() > 0;
      if (erase_q.size() > 0) begin
        erase.die <= 6'(erase_q[0].die);
        erase.plane_mask <= erase_q[0].plane_mask;
        erase.block <= 12'(erase_q[0].block);
      end
    end
  end

  // Staging reads answer one cycle later
  always @(posedge clk) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (rst_n && stg_rd_valid[c]) begin
        stg_rd_data[c] <= stage_data(int'(stg_rd_id[c]), int'(stg_rd_unit[c]));
        if (!stage_used[stg_rd_id[c]])
          fail($sformatf("staging read of idle stage %0d", stg_rd_id[c]));
      end else begin
        stg_rd_data[c] <= 'x;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request packets: ordering, priority and die occupancy checks

  task automatic start_status(int c, int slot, bit suspend, int kind, fop_hdr_t hdr, op_t op);
    sts_pkt_t pkt;
    fop_sts_hdr_t sh;
    sts_beat_t beat;
    int busy;
    pkt.slot = slot;
    pkt.suspend = suspend;
    sh = '0;
    sh.op_id = hdr.op_id;
    for (int p = 0; p < 4; p++) sh.plane_result[p] = 3'(FopOk);
    if (kind == 2 || kind == 3) begin
      if ($urandom_range(0, 9) == 0) begin
        sh.result = FopProgramFail;
        sh.plane_result[$urandom_range(0, 3)] = 3'(FopProgramFail);
      end else begin
        sh.result = FopOk;
      end
      exp_prog[op.tag] = '{
          stage_id: 9'(op.tag),
          result: sh.result,
          plane_result: sh.plane_result
      };
      exp_prog_valid[op.tag] = 1;
      busy = $urandom_range(prog_busy_max / 3, prog_busy_max);
    end else if (kind == 4) begin
      sh.result = ($urandom_range(0, 9) == 0) ? FopEraseFail : FopOk;
      exp_erase.push_back('{die: 6'(op.die), block: 12'(op.block), result: sh.result,
                          plane_result: sh.plane_result});
      busy = $urandom_range(erase_busy_max / 3, erase_busy_max);
    end else begin
      sh.result = FopOk;
      busy = $urandom_range(5, read_busy_max);
    end
    if (kind >= 5) begin
      sysop_beat_t sb;
      if (kind == 6) begin
        sh.result = ($urandom_range(0, 4) == 0) ? FopProgramFail : FopOk;
      end else if (kind == 7) begin
        sh.result = ($urandom_range(0, 4) == 0) ? FopEraseFail : FopOk;
      end else begin
        sh.result = FopOk;
      end
      sh.plane_result[$urandom_range(0, 3)] = 3'($urandom_range(0, 4));
      sb = '0;
      sb.tag = 6'(op.tag);
      sb.die = 6'(op.die);
      sb.header = 1'b1;
      sb.last = kind != 5;
      sb.result = sh.result;
      sb.plane_result = sh.plane_result;
      exp_sys[op.tag].push_back(sb);
      busy = (kind == 5) ? $urandom_range(5, read_busy_max) : (kind == 6) ?
          $urandom_range(prog_busy_max / 3, prog_busy_max) : $urandom_range(erase_busy_max / 3, erase_busy_max);
    end
    beat.last = (kind == 2 || kind == 3 || kind == 4 || kind == 6 || kind == 7);
    beat.data = FopStsUnitWidth'(sh);
    pkt.beats.push_back(beat);
    if (kind == 0 || kind == 1 || kind == 5) begin
      int n;
      int k;
      n = $countones(hdr.unit_mask);
      k = 0;
      for (int u = 0; u < 16; u++) begin
        if (hdr.unit_mask[u]) begin
          fop_sts_unit_t su;
          int roll;
          roll = $urandom_range(0, 9);
          su.result = (roll == 0) ? FopUncorrectable : (roll == 1) ? FopErased : FopOk;
          su.spare = random_spare();
          k++;
          beat.last = (k == n);
          beat.data = su;
          pkt.beats.push_back(beat);
          if (kind == 5) begin
            exp_sys[op.tag].push_back('{tag: 6'(op.tag), header: 1'b0, unit: 4'(u), last: k == n,
                                        result: su.result, plane_result: '0, spare: su.spare, die: 6'(op.die)});
          end else if (kind == 0) begin
            exp_hrd_result[op.tag] = su.result;
            exp_hrd_spare[op.tag]  = su.spare;
            exp_hrd_valid[op.tag]  = 1;
          end else begin
            exp_gcr[op.tag].push_back('{gc_id: 5'(op.tag), unit: 4'(u), last: k == n,
                                      result: su.result, spare: su.spare});
          end
        end
      end
    end
    if (suspend) begin
      sus_state[c][slot] = 1;
      sus_until[c][slot] = cycle + busy;
      sus_pkt[c][slot]   = pkt;
      main_until[c][slot] += busy;
      suspends++;
    end else begin
      main_state[c][slot] = 1;
      main_until[c][slot] = cycle + busy;
      main_kind[c][slot]  = kind;
      main_pkt[c][slot]   = pkt;
    end
  endtask

  task automatic check_packet(int c);
    fop_hdr_t hdr;
    int d;
    int slot;
    op_t op;
    int kind;
    hdr = fop_hdr_t'(req_beats[c][0].data[FopHdrWidth-1:0]);
    kind = 0;
    d = int'(hdr.die);
    slot = d / NumChannels;
    if (d % NumChannels != c) fail($sformatf("die %0d sent on channel %0d", d, c));
    if (hdr.plane_mask != planes_of(hdr.unit_mask) && hdr.opcode != FopErase)
      fail("plane mask does not match units");
    if (hdr.opcode == FopErase) begin
      if (req_beats[c].size() != 1) fail("erase with unit beats");
    end else if (req_beats[c].size() != 1 + $countones(hdr.unit_mask)) begin
      fail($sformatf("packet has %0d beats for mask %h", req_beats[c].size(), hdr.unit_mask));
    end

    if (hdr.op_id >= 9'(SysOpBase)) begin
      int k;
      kind = 0;
      if (hdr.op_id != 9'(SysOpBase + d)) fail("system op_id");
      if (sys_wait[d].size() == 0) begin
        fail($sformatf("unexpected system op on die %0d", d));
        return;
      end
      op = sys_wait[d].pop_front();
      kind = op.kind;
      if (hdr.opcode != ((kind == 5) ? FopRead : (kind == 6) ? FopProgram : FopErase) ||
          hdr.block != 12'(op.block) || hdr.page != 10'(op.page) || hdr.unit_mask != op.unit_mask ||
          hdr.suspend_ok)
        fail($sformatf("system op header on die %0d", d));
      if (kind == 7 && hdr.plane_mask != op.plane_mask) fail("system erase plane mask");
      if (main_state[c][slot] != 0 || sus_state[c][slot] != 0)
        fail($sformatf("system op on busy die %0d", d));
      k = 0;
      for (int u = 0; u < 16; u++) begin
        if (op.unit_mask[u]) begin
          fop_unit_t got;
          data_ref_t want_ref;
          spare_t want_spare;
          got = fop_unit_t'(req_beats[c][k+1].data);
          want_ref = op.spare_only ? data_ref_t'({DataRefPad, 40'h0}) :
                                     data_ref_t'({DataRefDram, op.dram_base + 40'(k) * 40'd4096});
          want_spare = '0;
          if (kind == 6) begin
            want_spare = op.spare;
            want_spare.lba = op.spare.lba + 32'(k);
          end
          if (got.data_ref != want_ref) fail($sformatf("system op unit %0d data_ref on die %0d", u, d));
          if (got.spare != want_spare) fail($sformatf("system op unit %0d spare on die %0d", u, d));
          k++;
        end
      end
      if (sys_overtakes[d] > 1)
        fail($sformatf("system op on die %0d waited behind %0d table ops", d, sys_overtakes[d]));
      stat_sys++;
      if (op.spare_only) stat_sys_pad++;
      sys_running++;
      if (sys_running > max_sys_running) max_sys_running = sys_running;
    end else if (hdr.op_id >= 256) begin
      // Host read: oldest waiting read of the die
      kind = 0;
      if (hdr.op_id != 9'(256 + d)) fail("host read op_id");
      if (read_wait[d].size() == 0) begin
        fail($sformatf("unexpected host read on die %0d", d));
        return;
      end
      op = read_wait[d].pop_front();
      if (hdr.opcode != FopRead || hdr.block != 12'(op.block) || hdr.page != 10'(op.page) ||
          hdr.unit_mask != op.unit_mask)
        fail($sformatf("host read on die %0d out of arrival order or wrong fields", d));
      if (unit_ref(req_beats[c][1]) != {DataRefHost, 40'(op.handle)}) fail("host read data_ref");
      // The erase status may have left the port just before the pick, so the die can already be idle
      if (hdr.suspend_ok && main_state[c][slot] != 0) begin
        if (main_kind[c][slot] != 4 || sus_state[c][slot] != 0)
          fail($sformatf("suspend read on die %0d beside an op other than an erase", d));
      end else if (main_state[c][slot] != 0 || sus_state[c][slot] != 0) begin
        fail($sformatf("host read on busy die %0d", d));
      end
      if (op.gc_behind > 0) reads_behind_gc++;
      reads_since_nonread[d]++;
      if (nonread_pending[d] > 0 && !hdr.suspend_ok) begin
        read_streak[d]++;
        if (read_streak[d] > max_streak) max_streak = read_streak[d];
        if (read_streak[d] > StreakLimit + StreakSlack)
          fail($sformatf("die %0d served %0d reads while an op waited", d, read_streak[d]));
      end
      stat_reads++;
      start_status(c, slot, hdr.suspend_ok && main_state[c][slot] != 0, 0, hdr, op);
      return;
    end

    if (kind < 5) begin
      if (op_id_busy[c][hdr.op_id[7:0]])
        fail($sformatf("op_id %0d reused while outstanding", hdr.op_id));
      op_id_busy[c][hdr.op_id[7:0]] = 1;
      if (hdr.suspend_ok) fail("suspend_ok on a table op");
      if (main_state[c][slot] != 0 || sus_state[c][slot] != 0)
        fail($sformatf("second op on busy die %0d", d));
      // A waiting system op ranks above every table op
      if (sys_wait[d].size() != 0 && sys_wait[d][0].accepted_at < cycle - 1) sys_overtakes[d]++;
    end

    if (kind >= 5) begin
      // checked above
    end else if (hdr.opcode == FopProgram) begin
      int stage;
      int cls;
      stage = int'(unit_ref(req_beats[c][1]).addr) >> 4;
      cls   = -1;
      for (int k = 1; k <= 2; k++) begin
        if (table_wait[d][k].size() > 0 && table_wait[d][k][0].tag == stage) cls = k;
      end
      if (cls < 0) begin
        fail($sformatf("program of stage %0d is not the head of its queue on die %0d", stage, d));
        return;
      end
      op   = table_wait[d][cls].pop_front();
      kind = op.kind;
      if (hdr.block != 12'(op.block) || hdr.page != 10'(op.page) || hdr.unit_mask != op.unit_mask ||
          hdr.plane_mask != op.plane_mask)
        fail("program header fields");
      if (last_page[d][op.handle] >= op.page) fail($sformatf("page order broken on die %0d", d));
      last_page[d][op.handle] = op.page;
      begin
        int k;
        k = 1;
        for (int u = 0; u < 16; u++) begin
          if (op.unit_mask[u]) begin
            if (fop_unit_t'(req_beats[c][k].data) != stage_data(stage, u))
              fail("program unit beat data");
            k++;
          end
        end
      end
      stat_prog++;
    end else if (hdr.opcode == FopRead) begin
      if (table_wait[d][0].size() == 0) begin
        fail("unexpected GC read");
        return;
      end
      op   = table_wait[d][0].pop_front();
      kind = 1;
      if (hdr.block != 12'(op.block) || hdr.page != 10'(op.page) || hdr.unit_mask != op.unit_mask)
        fail("GC read header fields or order");
      begin
        int k;
        k = 1;
        for (int u = 0; u < 16; u++) begin
          if (op.unit_mask[u]) begin
            if (unit_ref(req_beats[c][k]) != {DataRefGc, 40'(GcBufBase + 32'(op.buf_idx[u]))})
              fail("GC read data_ref");
            k++;
          end
        end
      end
      stat_gcr++;
    end else begin
      if (table_wait[d][3].size() == 0) begin
        fail("unexpected erase");
        return;
      end
      op   = table_wait[d][3].pop_front();
      kind = 4;
      if (hdr.block != 12'(op.block) || hdr.plane_mask != op.plane_mask || hdr.unit_mask != 0)
        fail("erase header fields or order");
      stat_erase++;
    end

    // Waiting reads were overtaken; a second overtake needs a full read streak first
    for (int i = 0; i < read_wait[d].size(); i++) begin
      if (read_wait[d][i].accepted_at < cycle - 1) begin
        read_wait[d][i].overtakes++;
        if (read_wait[d][i].overtakes >= 2 && reads_since_nonread[d] < StreakLimit)
          fail($sformatf("read on die %0d waited behind %0d ops", d, read_wait[d][i].overtakes));
      end
    end
    // Read latency: no host read waits behind more than one GC program on its die
    if (kind == 3) begin
      for (int i = 0; i < read_wait[d].size(); i++) begin
        read_wait[d][i].gc_starts++;
        read_wait[d][i].gc_behind++;
        if (read_wait[d][i].gc_behind > max_gc_behind) max_gc_behind = read_wait[d][i].gc_behind;
        if (read_wait[d][i].gc_starts > 1)
          fail($sformatf(
               "host read %0d on die %0d (accepted at %0d) saw %0d GC program starts",
               read_wait[d][i].tag,
               d,
               read_wait[d][i].accepted_at,
               read_wait[d][i].gc_starts
               ));
        else if (read_wait[d][i].gc_behind > 1)
          fail($sformatf(
               "host read %0d on die %0d (accepted at %0d) waited behind %0d GC programs",
               read_wait[d][i].tag,
               d,
               read_wait[d][i].accepted_at,
               read_wait[d][i].gc_behind
               ));
      end
    end
    // The streak bound releases the oldest waiting op. A GC program can be held back by a read that already
    // waited behind one, so a waiting GC program counts only when the released op is one.
    if (check_escape_age && read_streak[d] >= StreakLimit && kind < 5) begin
      for (int k = 0; k < 4; k++) begin
        if (k == kind_class(kind) || table_wait[d][k].size() == 0) continue;
        if (k == 2 && kind != 3) continue;
        escape_age_compares++;
        if (kind == 1 && k == 1) escape_gcr_first++;
        if (table_wait[d][k][0].accepted_at + EscapeSkew < op.accepted_at)
          fail($sformatf(
               "streak bound on die %0d released an op accepted at %0d ahead of one accepted at %0d",
               d,
               op.accepted_at,
               table_wait[d][k][0].accepted_at
               ));
      end
    end
    if (read_streak[d] >= StreakLimit) begin
      starved_releases++;
      if (kind == 3) starved_gc_releases++;
    end
    reads_since_nonread[d] = 0;
    read_streak[d] = 0;
    nonread_pending[d]--;
    start_status(c, slot, 0, kind, hdr, op);
  endtask

  // ---------------------------------------------------------------------------
  // Die models

  for (genvar c = 0; c < NumChannels; c++) begin : g_die_model
    always @(posedge clk) begin
      if (!rst_n) begin
        fop_req_ready[c] <= 1'b0;
        fop_sts_valid[c] <= 1'b0;
      end else begin
        // Requests
        if (fop_req_valid[c] && fop_req_ready[c]) begin
          req_beats[c].push_back(fop_req[c]);
          if (fop_req[c].last) begin
            check_packet(c);
            req_beats[c].delete();
          end
        end
        fop_req_ready[c] <= $urandom_range(0, 99) < req_ready_pct;

        // Finished ops queue their statuses
        for (int s = 0; s < DiesPerChannel; s++) begin
          if (sus_state[c][s] == 1 && cycle >= sus_until[c][s]) begin
            sus_state[c][s] = 2;
            sts_out[c].push_back(sus_pkt[c][s]);
          end
          if (main_state[c][s] == 1 && sus_state[c][s] != 1 && cycle >= main_until[c][s]) begin
            main_state[c][s] = 2;
            sts_out[c].push_back(main_pkt[c][s]);
          end
        end

        // Statuses
        if (fop_sts_valid[c] && fop_sts_ready[c]) begin
          sts_beat_t b;
          b = sts_out[c][0].beats.pop_front();
          if (b.last) begin
            int s;
            s = sts_out[c][0].slot;
            if (sts_out[c][0].suspend) begin
              sus_state[c][s] = 0;
            end else begin
              fop_sts_hdr_t h;
              main_state[c][s] = 0;
              h = fop_sts_hdr_t'(main_pkt[c][s].beats[0].data[FopStsHdrWidth-1:0]);
              if (h.op_id < 256) op_id_busy[c][h.op_id[7:0]] = 0;
              if (h.op_id >= 9'(SysOpBase)) sys_running--;
            end
            void'(sts_out[c].pop_front());
          end
        end
        if (sts_out[c].size() > 0 && $urandom_range(0, 99) < sts_valid_pct) begin
          fop_sts_valid[c] <= 1'b1;
          fop_sts[c] <= '{last: sts_out[c][0].beats[0].last, data: sts_out[c][0].beats[0].data};
        end else if (!(fop_sts_valid[c] && !fop_sts_ready[c])) begin
          fop_sts_valid[c] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion checks

  always @(posedge clk) begin
    if (rst_n) begin
      if (hrd_cpl_valid) begin
        int id;
        id = int'(hrd_cpl.cmd_id);
        if (!exp_hrd_valid[id]) begin
          fail($sformatf("unexpected host read completion %0d", id));
        end else begin
          if (hrd_cpl.result != fop_result_e'(exp_hrd_result[id]) || hrd_cpl.spare != exp_hrd_spare[id])
            fail($sformatf("host read %0d completion data", id));
          exp_hrd_valid[id] = 0;
          cmd_used[id] = 0;
          completed++;
        end
      end
      if (gcr_beat_valid) begin
        int id;
        id = int'(gcr_beat.gc_id);
        if (exp_gcr[id].size() == 0) begin
          fail($sformatf("unexpected GC read beat %0d", id));
        end else begin
          if (gcr_beat != exp_gcr[id][0]) fail($sformatf("GC read %0d beat mismatch", id));
          void'(exp_gcr[id].pop_front());
          if (gcr_beat.last) begin
            gc_used[id] = 0;
            completed++;
            table_outstanding[(gcr_done_die(id))%NumChannels]--;
          end
        end
      end
      if (prog_cpl_valid) begin
        int id;
        id = int'(prog_cpl.stage_id);
        if (!exp_prog_valid[id]) begin
          fail($sformatf("unexpected program completion %0d", id));
        end else begin
          if (prog_cpl != exp_prog[id]) fail($sformatf("program %0d completion data", id));
          exp_prog_valid[id] = 0;
          stage_used[id] = 0;
          completed++;
          table_outstanding[stage_die[id]%NumChannels]--;
        end
      end
      if (sysop_beat_valid && !sysop_beat_ready_q) fail("system op beat after a cycle without ready");
      if (sysop_beat_valid) begin
        int id;
        id = int'(sysop_beat.tag);
        if (exp_sys[id].size() == 0) begin
          fail($sformatf("unexpected system op beat, tag %0d", id));
        end else begin
          if (sysop_beat != exp_sys[id][0])
            fail($sformatf("system op beat mismatch, tag %0d: got %p, expected %p", id, sysop_beat, exp_sys[id][0]));
          void'(exp_sys[id].pop_front());
          if (sysop_beat.last) begin
            if (exp_sys[id].size() != 0) fail($sformatf("system op %0d ended early", id));
            sys_tag_used[id] = 0;
            sys_die_out[sys_tag_die[id]] = 0;
            completed++;
          end
        end
      end
      if (erase_cpl_valid) begin
        int found;
        found = -1;
        foreach (exp_erase[i]) begin
          if (found < 0 && exp_erase[i].die == erase_cpl.die && exp_erase[i].block == erase_cpl.block)
            found = i;
        end
        if (found < 0) begin
          fail("unexpected erase completion");
        end else begin
          if (erase_cpl != exp_erase[found]) fail("erase completion data");
          exp_erase.delete(found);
          completed++;
          table_outstanding[int'(erase_cpl.die)%NumChannels]--;
        end
      end
    end
  end

  // The issuer holds system-op beats back at random
  always @(posedge clk) begin
    if (!rst_n) begin
      sysop_beat_ready <= 1'b0;
      sysop_beat_ready_q <= 1'b0;
    end else begin
      sysop_beat_ready <= $urandom_range(0, 99) < 70;
      sysop_beat_ready_q <= sysop_beat_ready;
    end
  end

  always @(posedge clk) begin
    if (gcr_valid && gcr_ready) gcr_die[gcr.gc_id] = int'(gcr.die);
    if (prog_valid && prog_ready) stage_die[prog.stage_id] = int'(prog.die);
  end

  // ---------------------------------------------------------------------------
  // Phases

  task automatic clear_model();
    hrd_q.delete();
    gcr_q.delete();
    prog_q.delete();
    erase_q.delete();
    sys_q.delete();
    exp_erase.delete();
    sys_running = 0;
    for (int d = 0; d < NumDies; d++) sys_die_out[d] = 0;
    for (int i = 0; i < 64; i++) begin
      sys_tag_used[i] = 0;
      exp_sys[i].delete();
    end
    for (int d = 0; d < NumDies; d++) begin
      read_wait[d].delete();
      sys_wait[d].delete();
      sys_overtakes[d] = 0;
      for (int k = 0; k < 4; k++) begin
        table_wait[d][k].delete();
        next_page[d][k] = 0;
        last_page[d][k] = -1;
      end
      nonread_pending[d] = 0;
      reads_since_nonread[d] = 0;
      read_streak[d] = 0;
    end
    for (int c = 0; c < NumChannels; c++) begin
      table_outstanding[c] = 0;
      sts_out[c].delete();
      req_beats[c].delete();
      for (int s = 0; s < DiesPerChannel; s++) begin
        main_state[c][s] = 0;
        sus_state[c][s]  = 0;
      end
      for (int i = 0; i < 256; i++) op_id_busy[c][i] = 0;
    end
    for (int i = 0; i < 64; i++) begin
      cmd_used[i] = 0;
      exp_hrd_valid[i] = 0;
    end
    for (int i = 0; i < 32; i++) begin
      gc_used[i] = 0;
      exp_gcr[i].delete();
    end
    for (int i = 0; i < 512; i++) begin
      stage_used[i] = 0;
      exp_prog_valid[i] = 0;
    end
    submitted = 0;
    completed = 0;
  endtask

  task automatic drain(string phase);
    int start;
    stimulus_on = 0;
    start = cycle;
    while ((hrd_q.size() + gcr_q.size() + prog_q.size() + erase_q.size() + sys_q.size() > 0 ||
            submitted != completed) &&
           cycle - start < 100000) begin
      @(posedge clk);
    end
    if (submitted != completed)
      fail($sformatf("%s: %0d ops submitted, %0d completed", phase, submitted, completed));
    $display(
        "%s: %0d ops, %0d reads, %0d GC reads, %0d programs, %0d erases, %0d system ops, %0d suspends, max streak %0d",
        phase, completed, stat_reads, stat_gcr, stat_prog, stat_erase, stat_sys, suspends, max_streak);
  endtask

  task automatic run_phase(int cycles);
    stimulus_on = 1;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic set_mix(int rd, int gr, int pg, int er);
    read_pct  = rd;
    gcr_pct   = gr;
    prog_pct  = pg;
    erase_pct = er;
  endtask

  // Starvation: one die gets a steady read stream while programs wait
  task automatic starve_phase();
    int compares_before;
    compares_before = escape_age_compares;
    check_escape_age = 1;
    die_lo = 5;
    die_hi = 5;
    set_mix(97, 0, 3, 0);
    read_busy_max = 8;
    prog_busy_max = 30;
    req_ready_pct = 100;
    sts_valid_pct = 100;
    run_phase(6000);
    drain("starvation");
    check_escape_age = 0;
    $display("starvation: %0d waiting ops compared in age with an op released by the streak bound",
             escape_age_compares - compares_before);
    if (starved_releases == 0) fail("no program was released by the read streak bound");
  endtask

  // Deep read queue: all 64 read slots on one die, GC programs (long) always waiting; reads queued while a GC program
  // runs and reads served before them use up the escape count, and the escape must still release GC programs
  task automatic deep_queue_phase();
    int releases_before;
    int gc_releases_before;
    releases_before = starved_releases;
    gc_releases_before = starved_gc_releases;
    max_read_queue = 0;
    gc_prog_only = 1;
    die_lo = 9;
    die_hi = 9;
    set_mix(92, 0, 8, 0);
    read_busy_max = 12;
    prog_busy_max = 900;
    req_ready_pct = 100;
    sts_valid_pct = 100;
    run_phase(40000);
    drain("deep read queue");
    gc_prog_only = 0;
    $display(
        "deep read queue: %0d reads queued on one die at most, %0d GC programs released by the streak bound",
        max_read_queue, starved_gc_releases - gc_releases_before);
    if (max_read_queue < 60)
      fail($sformatf("deep read queue only reached %0d reads", max_read_queue));
    if (starved_gc_releases == gc_releases_before)
      fail("no GC program was released by the read streak bound");
  endtask

  // Escape order: host programs and GC reads wait on one die under a read stream. With no GC program there is no
  // taint, so every op the streak bound releases must be the oldest, and a GC read must at times go first.
  task automatic escape_order_phase();
    int compares_before;
    int releases_before;
    compares_before = escape_age_compares;
    releases_before = escape_gcr_first;
    check_escape_age = 1;
    host_prog_only = 1;
    die_lo = 13;
    die_hi = 13;
    set_mix(96, 2, 2, 0);
    read_busy_max = 8;
    prog_busy_max = 30;
    req_ready_pct = 100;
    sts_valid_pct = 100;
    run_phase(8000);
    drain("escape order");
    check_escape_age = 0;
    host_prog_only = 0;
    $display("escape order: %0d waiting ops compared in age, %0d GC reads released ahead of a host program",
             escape_age_compares - compares_before, escape_gcr_first - releases_before);
    if (escape_gcr_first == releases_before)
      fail("the streak bound never released a GC read ahead of a waiting host program");
  endtask

  // System ops alone on every die, as rebuild issues them: each die must run one while the others do
  task automatic system_scan_phase();
    max_sys_running = 0;
    die_lo = 0;
    die_hi = NumDies - 1;
    set_mix(0, 0, 0, 0);
    sys_pct = 100;
    sys_spread = 1;
    read_busy_max  = 300;
    prog_busy_max  = 300;
    erase_busy_max = 300;
    req_ready_pct  = 100;
    sts_valid_pct  = 100;
    run_phase(6000);
    drain("system scan");
    sys_pct = 0;
    sys_spread = 0;
    $display("system scan: %0d system ops (%0d spare only), %0d dies busy with one at most", stat_sys, stat_sys_pad,
             max_sys_running);
    if (max_sys_running < NumDies / 2)
      fail($sformatf("system ops ran on only %0d dies at once", max_sys_running));
  endtask

  // Read priority: reads wait behind at most the running op
  task automatic priority_phase();
    die_lo = 0;
    die_hi = 15;
    set_mix(40, 20, 30, 10);
    read_busy_max  = 30;
    prog_busy_max  = 200;
    erase_busy_max = 900;
    req_ready_pct  = 80;
    sts_valid_pct  = 80;
    run_phase(20000);
    drain("priority");
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    max_streak = 0;
    suspends = 0;
    starved_releases = 0;
    starved_gc_releases = 0;
    escape_age_compares = 0;
    check_escape_age = 0;
    max_gc_behind = 0;
    reads_behind_gc = 0;
    max_read_queue = 0;
    gc_prog_only = 0;
    host_prog_only = 0;
    escape_gcr_first = 0;
    erase_block_serial = 0;
    sys_pct = 0;
    sys_spread = 0;
    sys_next_die = 0;
    stat_sys = 0;
    stat_sys_pad = 0;
    max_sys_running = 0;
    stimulus_on = 0;
    enforce_bank_limit = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.gc_buf_base = GcBufBase;
    clear_model();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    priority_phase();
    system_scan_phase();
    starve_phase();
    deep_queue_phase();
    escape_order_phase();

    // Full mix over all dies with backpressure, then a reset in mid-traffic
    die_lo = 0;
    die_hi = NumDies - 1;
    set_mix(35, 20, 35, 10);
    sys_pct = 8;
    read_busy_max  = 40;
    prog_busy_max  = 150;
    erase_busy_max = 500;
    req_ready_pct  = 60;
    sts_valid_pct  = 60;
    run_phase(15000);
    rst_n <= 1'b0;
    stimulus_on = 0;
    repeat (3) @(posedge clk);
    clear_model();
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    run_phase(15000);
    drain("mixed after reset");
    sys_pct = 0;
    if (stat_sys_pad == 0) fail("no spare-only system read was sent");

    // Banks full: no limit, dies slow
    enforce_bank_limit = 0;
    die_lo = 0;
    die_hi = 7;
    set_mix(10, 30, 50, 10);
    prog_busy_max = 300;
    req_ready_pct = 90;
    sts_valid_pct = 90;
    run_phase(8000);
    drain("full banks");

    $display("read latency: %0d host reads waited behind a GC program, at most %0d (limit 1)",
             reads_behind_gc, max_gc_behind);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

  // Progress trace
  bit verbose;
  initial verbose = $test$plusargs("verbose");
  always @(posedge clk) begin
    if (verbose && cycle % 2000 == 0) begin
      $display(
          "[%0d] rst %0b submitted %0d completed %0d queued %0d/%0d/%0d/%0d reads %0d table %p",
          cycle, rst_n, submitted, completed, hrd_q.size(), gcr_q.size(), prog_q.size(),
          erase_q.size(), stat_reads, table_outstanding);
    end
  end

  initial begin
    #(MaxCycles * 10);
    $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

endmodule
