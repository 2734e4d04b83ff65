// Testbench of hsw_fifo in its flop and RAM forms against a queue model
module tb_hsw_fifo_lane #(
    parameter int Width = 16,
    parameter int Depth = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  int   cycle,
    input  bit   clear_on,
    output int   errors,
    output int   pops,
    output int   max_fill
);

  localparam int CountWidth = $clog2(Depth) + 1;

  logic clear;
  logic push_valid;
  logic push_ready;
  logic [Width-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [Width-1:0] pop_data;
  logic [CountWidth-1:0] count;

  hsw_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  logic [Width-1:0] model[$];
  int push_pct;
  int pop_pct;
  int waiting;

  function automatic logic [Width-1:0] random_word();
    logic [Width+31:0] word;
    for (int k = 0; k < Width; k += 32) word[k+:32] = $urandom;
    return word[Width-1:0];
  endfunction

  task automatic fail(string message);
    errors++;
    $error("%m cycle %0d: %s", cycle, message);
  endtask

  initial begin
    errors = 0;
    pops = 0;
    max_fill = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      push_valid <= 1'b0;
      pop_ready <= 1'b0;
      clear <= 1'b0;
      push_data <= '0;
      waiting  = 0;
      push_pct = 50;
      pop_pct  = 50;
    end else begin
      // Compare with the model before this edge takes effect
      if (32'(count) != model.size())
        fail($sformatf("count %0d, model holds %0d", count, model.size()));
      if (push_ready != (!clear && model.size() < Depth)) fail("push_ready wrong");
      if (pop_valid && (clear || model.size() == 0)) fail("pop_valid with nothing to pop");
      if (pop_valid && pop_data != model[0])
        fail($sformatf("head %0h, expected %0h", pop_data, model[0]));

      // The RAM form may take a few cycles to show a head that was pushed behind others
      waiting = (model.size() != 0 && !pop_valid && !clear) ? waiting + 1 : 0;
      if (waiting > 3) fail("entries held but pop_valid stays low");

      if (clear) begin
        model.delete();
      end else begin
        if (pop_valid && pop_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (push_valid && push_ready) model.push_back(push_data);
      end
      if (model.size() > max_fill) max_fill = model.size();

      // Traffic mix changes every 200 cycles, including full-rate phases
      if (cycle % 200 == 0) begin
        case ($urandom_range(
            3, 0
        ))
          0: begin
            push_pct = 100;
            pop_pct  = 100;
          end
          1: begin
            push_pct = 90;
            pop_pct  = 20;
          end
          2: begin
            push_pct = 20;
            pop_pct  = 90;
          end
          default: begin
            push_pct = $urandom_range(100, 0);
            pop_pct  = $urandom_range(100, 0);
          end
        endcase
      end

      // Valid is held with its data until accepted
      if (!push_valid || push_ready || clear) begin
        push_valid <= $urandom_range(99, 0) < push_pct;
        push_data  <= random_word();
      end
      pop_ready <= $urandom_range(99, 0) < pop_pct;
      clear <= clear_on && ($urandom_range(499, 0) == 0);
    end
  end

endmodule

module tb_hsw_fifo;

  localparam int NumLanes = 3;
  localparam int Cycles = 20000;

  logic clk;
  logic rst_n;
  int cycle = 0;
  bit clear_on;
  int errors[NumLanes];
  int pops[NumLanes];
  int max_fill[NumLanes];
  int top_errors = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Flop form, smallest form, and RAM form (64 x 80 bits is over the flop limit)
  tb_hsw_fifo_lane #(
      .Width(16),
      .Depth(4)
  ) u_small (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycle   (cycle),
      .clear_on(clear_on),
      .errors  (errors[0]),
      .pops    (pops[0]),
      .max_fill(max_fill[0])
  );

  tb_hsw_fifo_lane #(
      .Width(33),
      .Depth(2)
  ) u_two (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycle   (cycle),
      .clear_on(clear_on),
      .errors  (errors[1]),
      .pops    (pops[1]),
      .max_fill(max_fill[1])
  );

  tb_hsw_fifo_lane #(
      .Width(80),
      .Depth(64)
  ) u_ram (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycle   (cycle),
      .clear_on(clear_on),
      .errors  (errors[2]),
      .pops    (pops[2]),
      .max_fill(max_fill[2])
  );

  // Throughput of the RAM form with a steady stream
  task automatic check_rate();
    int start;
    start = pops[2];
    force u_ram.push_pct = 100;
    force u_ram.pop_pct = 100;
    repeat (100) @(posedge clk);
    start = pops[2];
    repeat (200) @(posedge clk);
    if (pops[2] - start < 195) begin
      $error("RAM form popped %0d in 200 cycles of steady traffic", pops[2] - start);
      top_errors++;
    end
    release u_ram.push_pct;
    release u_ram.pop_pct;
  endtask

  initial begin
    // Reset falls after time zero so that it is an edge also from a random start state
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    clear_on = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    repeat (Cycles / 2) @(posedge clk);
    check_rate();

    // Reset in mid-traffic, then clears
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    clear_on = 1'b1;
    repeat (Cycles / 2) @(posedge clk);

    for (int lane = 0; lane < NumLanes; lane++) begin
      $display("lane %0d: %0d pops, fill up to %0d", lane, pops[lane], max_fill[lane]);
      if (pops[lane] < Cycles / 10) begin
        $error("lane %0d moved too little data", lane);
        top_errors++;
      end
    end
    if (max_fill[0] != 4 || max_fill[1] != 2 || max_fill[2] != 64) begin
      $error("a FIFO never filled up");
      top_errors++;
    end
    if (errors.sum() + top_errors != 0) $fatal(1, "%0d errors", errors.sum() + top_errors);
    $display("PASS");
    $finish;
  end

endmodule
