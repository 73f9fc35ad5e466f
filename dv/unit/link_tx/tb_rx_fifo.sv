module tb_rx_fifo;
  import sbr_pkg::*;

  localparam int unsigned DEPTH = BUF_DEPTH;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RANDOM_CYCLES = 200_000;
  localparam flit_t BAD_END = '{data: '0, kind: KIND_END_BAD};

  logic                       clk;
  logic                       rst_n;
  logic                       push;
  flit_t                      push_flit;
  logic                       abort;
  logic                       full;
  flit_t                      flit;
  logic                       valid;
  logic                       ready;
  logic        [CREDIT_W-1:0] count;
  logic                       slot_freed;

  // reference model
  flit_t                      model_q               [$];
  bit                         model_pending;

  int unsigned                cycle;
  int unsigned                errors;
  string                      first_error;
  bit                         done = 1'b0;
  int unsigned                reads;
  int unsigned                freed;
  int unsigned                count_retag;
  int unsigned                count_pending;
  int unsigned                count_last_read_abort;
  int unsigned                count_full;
  int unsigned                count_push_abort;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      done = 1'b1;
      $display("FAIL unit_rx_fifo: watchdog expired");
      $fatal(1);
    end
  end

  sbr_rx_fifo #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push      (push),
      .i_push_flit (push_flit),
      .i_abort     (abort),
      .o_full      (full),
      .o_flit      (flit),
      .o_valid     (valid),
      .i_ready     (ready),
      .o_count     (count),
      .o_slot_freed(slot_freed)
  );

  // an assertion that stops the simulator still leaves a result line
  final begin
    if (!done) $display("FAIL unit_rx_fifo: stopped by a failed assertion");
  end

  task automatic fail(input string reason);
    string text;
    text = $sformatf("cycle %0d: %s", cycle, reason);
    if (errors == 0) first_error = text;
    errors++;
    $display("ERROR %s", text);
  endtask

  // compare outputs with the model once the inputs of this cycle are set,
  // then advance the model as the clock edge will
  task automatic step();
    bit read;
    #1;
    if (valid !== (model_pending || model_q.size() != 0)) begin
      fail($sformatf("valid %0b, model pending %0b size %0d", valid, model_pending, model_q.size()
           ));
    end
    if (count !== CREDIT_W'(model_q.size())) begin
      fail($sformatf("count %0d, model %0d", count, model_q.size()));
    end
    if (full !== (model_q.size() == DEPTH)) fail("full flag");
    if (valid) begin
      if (model_pending && flit !== BAD_END) fail("pending end not at the head");
      if (!model_pending && flit !== model_q[0]) begin
        fail($sformatf(
             "head %h/%0d, model %h/%0d", flit.data, flit.kind, model_q[0].data, model_q[0].kind));
      end
    end
    read = valid && ready;
    if (slot_freed !== (read && !model_pending)) fail("slot freed pulse");

    if (read) begin
      reads++;
      if (model_pending) begin
        model_pending = 1'b0;
      end else begin
        void'(model_q.pop_front());
        freed++;
      end
    end
    if (push) model_q.push_back(push_flit);
    if (abort) begin
      if (model_q.size() != 0) begin
        model_q[$] = BAD_END;
        count_retag++;
      end else begin
        model_pending = 1'b1;
        count_pending++;
      end
    end
    @(negedge clk);
  endtask

  function automatic flit_t random_flit();
    flit_t value;
    value.data = $urandom;
    value.kind = flit_kind_e'($urandom_range(3));
    return value;
  endfunction

  task automatic idle_inputs();
    push      = 1'b0;
    push_flit = '0;
    abort     = 1'b0;
    ready     = 1'b0;
  endtask

  // directed: fill, retag the newest while full, drain
  task automatic test_fill_retag();
    for (int i = 0; i < DEPTH; i++) begin
      idle_inputs();
      push      = 1'b1;
      push_flit = random_flit();
      step();
    end
    idle_inputs();
    if (!full) fail("not full after four pushes");
    count_full++;
    abort = 1'b1;
    step();
    idle_inputs();
    ready = 1'b1;
    while (valid) step();
    idle_inputs();
    step();
  endtask

  // directed: abort in the cycle the last entry leaves sets the pending end
  task automatic test_last_read_abort();
    idle_inputs();
    push      = 1'b1;
    push_flit = '{data: 32'h1234_5678, kind: KIND_HEAD};
    step();
    idle_inputs();
    ready = 1'b1;
    abort = 1'b1;
    count_last_read_abort++;
    step();
    idle_inputs();
    if (!valid || flit !== BAD_END) fail("pending end missing after last-read abort");
    // a new packet arriving behind the pending end
    push      = 1'b1;
    push_flit = '{data: 32'h0000_00aa, kind: KIND_HEAD};
    step();
    idle_inputs();
    ready = 1'b1;
    step();
    step();
    idle_inputs();
    step();
  endtask

  // directed: abort with a push in the same cycle tags the pushed entry
  task automatic test_push_abort();
    idle_inputs();
    push      = 1'b1;
    push_flit = '{data: 32'h0000_0001, kind: KIND_BODY};
    abort     = 1'b1;
    count_push_abort++;
    step();
    idle_inputs();
    ready = 1'b1;
    while (valid) step();
    idle_inputs();
    step();
  endtask

  // random traffic with legal aborts
  task automatic test_random();
    bit open;
    bit entered;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      idle_inputs();
      ready = ($urandom_range(99) < 45);
      if (model_q.size() < DEPTH && $urandom_range(99) < 40) begin
        push           = 1'b1;
        push_flit      = random_flit();
        push_flit.kind = open ? KIND_BODY : KIND_HEAD;
      end
      // an abort needs a packet whose header entered and whose end did not,
      // and never a second pending end
      if (open && entered && $urandom_range(
              99
          ) < 4 && !(model_pending && model_q.size() == 0 && !push)) begin
        abort = 1'b1;
      end
      if (push) begin
        entered = 1'b1;
        if (!open) open = 1'b1;
        else if (!abort && $urandom_range(99) < 25) begin
          push_flit.kind = ($urandom_range(1) != 0) ? KIND_END_GOOD : KIND_END_BAD;
          open = 1'b0;
          entered = 1'b0;
        end
      end
      if (abort) begin
        open    = 1'b0;
        entered = 1'b0;
      end
      if (model_q.size() == DEPTH) count_full++;
      if (abort && model_q.size() == 1 && !model_pending && ready && !push) begin
        count_last_read_abort++;
      end
      if (abort && push) count_push_abort++;
      step();
    end
    idle_inputs();
    ready = 1'b1;
    while (valid) step();
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    reads = 0;
    freed = 0;
    model_pending = 1'b0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_fill_retag();
    test_last_read_abort();
    test_push_abort();
    test_random();

    $display(
        "rx_fifo: reads %0d freed %0d retags %0d pending %0d last-read aborts %0d full %0d push+abort %0d",
        reads, freed, count_retag, count_pending, count_last_read_abort, count_full,
        count_push_abort);
    if (count_last_read_abort < 10 || count_full < 100 || count_pending < 10) begin
      fail("random run missed a corner");
    end
    if (errors == 0) begin
      done = 1'b1;
      $display("PASS unit_rx_fifo");
    end else begin
      done = 1'b1;
      $display("FAIL unit_rx_fifo: %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
    $finish;
  end

endmodule
