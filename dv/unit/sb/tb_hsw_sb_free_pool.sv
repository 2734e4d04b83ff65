// Unit testbench for the free pool: every pop must take the lowest count held, the one pushed first among equals
module tb_hsw_sb_free_pool;
  import hsw_pkg::*;

  localparam int unsigned PoolCountWidth = 16;
  localparam int unsigned Window = 64;
  localparam int unsigned Ops = 20000;

  logic clk;
  logic rst_n;
  logic clear;
  logic push_valid;
  logic push_ready;
  sb_id_t push_sb;
  logic [PoolCountWidth-1:0] push_count;
  logic pop_ready;
  logic pop;
  sb_id_t pop_sb;
  logic [FreeCountWidth-1:0] free_count;
  logic [FreeCountWidth-1:0] free_min;

  hsw_sb_free_pool #(
      .PoolCountWidth(PoolCountWidth)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .push_valid_i (push_valid),
      .push_ready_o (push_ready),
      .push_sb_i    (push_sb),
      .push_count_i (push_count),
      .pop_ready_o  (pop_ready),
      .pop_i        (pop),
      .pop_sb_o     (pop_sb),
      .count_o      (free_count),
      .min_restart_i(1'b0),
      .min_o        (free_min)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Model: the free superblocks in push order with their counts
  int held_sb[$];
  int held_count[$];
  bit in_pool[NumSuperblocks];
  int errors = 0;
  int pops = 0;
  int pushes = 0;
  int below_base = 0;

  function automatic int model_lo();
    int m = held_count[0];
    foreach (held_count[i]) if (held_count[i] < m) m = held_count[i];
    return m;
  endfunction

  function automatic int model_hi();
    int m = held_count[0];
    foreach (held_count[i]) if (held_count[i] > m) m = held_count[i];
    return m;
  endfunction

  // Counts more than Window - 1 above the lowest are taken as the lowest plus Window - 1, as the interface states
  function automatic int expected_index();
    int lo = model_lo();
    int best = 0;
    int best_key = Window;
    foreach (held_count[i]) begin
      int key = held_count[i] - lo;
      if (key > int'(Window) - 1) key = Window - 1;
      if (key < best_key) begin
        best_key = key;
        best = i;
      end
    end
    return best;
  endfunction

  task automatic push_one(int sb, int count);
    @(negedge clk);
    push_valid = 1'b1;
    push_sb = sb_id_t'(sb);
    push_count = PoolCountWidth'(count);
    while (!push_ready) @(negedge clk);
    @(negedge clk);
    push_valid = 1'b0;
    if (held_sb.size() != 0 && count < model_lo()) below_base++;
    held_sb.push_back(sb);
    held_count.push_back(count);
    in_pool[sb] = 1'b1;
    pushes++;
  endtask

  task automatic pop_one(string when);
    int index;
    int timeout = 0;
    @(negedge clk);
    while (!pop_ready && timeout < 200) begin
      @(negedge clk);
      timeout++;
    end
    if (!pop_ready) begin
      $error("%s: pool of %0d offers no pop within 200 cycles", when, held_sb.size());
      errors++;
      return;
    end
    index = expected_index();
    if (int'(pop_sb) != held_sb[index]) begin
      int got = -1;
      foreach (held_sb[i]) if (held_sb[i] == int'(pop_sb)) got = held_count[i];
      $error("%s: pop gives superblock %0d at count %0d, expected %0d at %0d (lowest %0d, highest %0d)", when,
             pop_sb, got, held_sb[index], held_count[index], model_lo(), model_hi());
      errors++;
      foreach (held_sb[i]) if (held_sb[i] == int'(pop_sb)) index = i;
    end
    pop = 1'b1;
    @(negedge clk);
    pop = 1'b0;
    in_pool[held_sb[index]] = 1'b0;
    held_sb.delete(index);
    held_count.delete(index);
    pops++;
  endtask

  function automatic int free_sb();
    int sb;
    do sb = $urandom_range(NumSuperblocks - 1); while (in_pool[sb]);
    return sb;
  endfunction

  // Random pushes and pops with every free count within the window of the others, pushes often right behind a pop
  // while the base still climbs
  task automatic random_phase();
    for (int k = 0; k < int'(Ops); k++) begin
      bit do_push = (held_sb.size() == 0) || ((held_sb.size() < 40) && ($urandom_range(1) == 0));
      if (do_push) begin
        int count;
        if (held_sb.size() == 0) begin
          count = 200 + $urandom_range(800);
        end else begin
          int lo = model_lo();
          int hi = model_hi();
          count = $urandom_range(lo + Window - 1, (hi >= Window - 1) ? hi - (Window - 1) : 0);
        end
        push_one(free_sb(), count);
      end else begin
        pop_one($sformatf("random pop %0d", pops));
      end
      repeat ($urandom_range(3) == 0 ? $urandom_range(60) : 0) @(negedge clk);
    end
    while (held_sb.size() != 0) pop_one("drain");
  endtask

  // A push while the base still climbs: 12 and 60 held, 12 taken, then 100 and 80 freed at once
  task automatic climb_phase();
    push_one(3, 12);
    push_one(4, 60);
    pop_one("climb: first pop");
    push_one(5, 100);
    push_one(6, 80);
    pop_one("climb: second pop");
    pop_one("climb: third pop");
    pop_one("climb: fourth pop");
  endtask

  // Free counts wider than the window: 12 and 80 held, then 11 freed. The window's top list is the base list once
  // the base moves down to 11.
  task automatic wide_phase();
    push_one(7, 12);
    push_one(8, 80);
    repeat (8) @(negedge clk);
    push_one(9, 11);
    pop_one("wide: first pop");
    pop_one("wide: second pop");
    pop_one("wide: third pop");
  endtask

  initial begin
    bit wide;
    wide = $test$plusargs("wide");
    rst_n = 1'b0;
    clear = 1'b0;
    push_valid = 1'b0;
    push_sb = '0;
    push_count = '0;
    pop = 1'b0;
    foreach (in_pool[i]) in_pool[i] = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    if (wide) begin
      wide_phase();
    end else begin
      climb_phase();
      random_phase();
    end

    $display("%0d pushes (%0d below the lowest held), %0d pops", pushes, below_base, pops);
    if (errors == 0) $display("PASS: tb_hsw_sb_free_pool");
    else $fatal(1, "FAIL: tb_hsw_sb_free_pool with %0d errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "FAIL: watchdog");
  end

endmodule
