module tb_rx_fifo;
  import sbr_pkg::*;

  localparam int unsigned DEPTH = BUF_DEPTH;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RANDOM_CYCLES = 300_000;
  localparam int unsigned INDEX_W = $clog2(FLIT_W);
  localparam flit_t BAD_END = '{data: '0, kind: KIND_END_BAD};

  logic                       clk;
  logic                       rst_n;
  logic                       bit_write;
  logic        [ INDEX_W-1:0] bit_index;
  logic                       flit_bit;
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
  bit                         reset_edge;
  int unsigned                reads;
  int unsigned                freed;
  int unsigned                count_retag;
  int unsigned                count_pending;
  int unsigned                count_last_read_abort;
  int unsigned                count_full;
  int unsigned                count_push_abort;
  int unsigned                count_cut_flit;

  // the flit in assembly: its data is written a bit at a time before the push
  logic        [  FLIT_W-1:0] assembly_word;
  int unsigned                assembly_bits;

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
      .i_bit_write (bit_write),
      .i_bit_index (bit_index),
      .i_bit       (flit_bit),
      .i_push      (push),
      .i_push_kind (push_flit.kind),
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
  // a stored end entry carries its data from its kind, header and payload
  // entries the bits written since the last push
  function automatic flit_t stored_flit(flit_t pushed);
    flit_t value;
    value = pushed;
    if (pushed.kind == KIND_END_GOOD) value.data = '0;
    if (pushed.kind == KIND_END_BAD) value.data = FLIT_W'(1) << END_TRAILER_SEEN_BIT;
    return value;
  endfunction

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
    if (push) model_q.push_back(stored_flit(push_flit));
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
    bit_write = 1'b0;
    bit_index = '0;
    flit_bit  = 1'b0;
    push      = 1'b0;
    push_flit = '0;
    abort     = 1'b0;
    ready     = 1'b0;
  endtask

  // next bit of the flit in assembly, in wire order
  task automatic drive_bit();
    bit_write = 1'b1;
    bit_index = INDEX_W'(assembly_bits);
    flit_bit  = assembly_word[assembly_bits];
    assembly_bits++;
  endtask

  // a whole flit written with no other activity, then pushed
  task automatic push_whole(input flit_t value);
    assembly_word = value.data;
    assembly_bits = 0;
    while (assembly_bits < FLIT_W) begin
      idle_inputs();
      drive_bit();
      step();
    end
    idle_inputs();
    push      = 1'b1;
    push_flit = value;
  endtask

  // With +reset_at_edge the reset changes by a nonblocking write at a rising edge,
  // as from a reset synchronizer flop, so it must be requested one cycle ahead
  // of its first edge. Otherwise it changes at the falling edge.
  task automatic request_reset();
    if (reset_edge) begin
      fork
        begin
          @(posedge clk);
          rst_n <= 1'b0;
        end
      join_none
    end
  endtask

  // reset held low at exactly `edges` rising edges, the model cleared with it
  // The cycle before the first reset edge is not compared, because the outputs
  // are free until that edge.
  task automatic reset_for(input int edges);
    if (reset_edge && rst_n !== 1'b0) fail("reset not requested ahead of its first edge");
    rst_n = 1'b0;
    for (int i = 0; i < edges; i++) begin
      #1;
      if (i != 0) begin
        if (valid !== 1'b0 || count !== '0 || full !== 1'b0 || slot_freed !== 1'b0)
          fail($sformatf("reset cycle %0d: valid %0b count %0d full %0b slot freed %0b", i, valid,
                         count, full, slot_freed));
      end
      model_q.delete();
      model_pending = 1'b0;
      if (reset_edge && i == edges - 1) begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      @(negedge clk);
      idle_inputs();
    end
    rst_n = 1'b1;
  endtask

  // reset with the buffer busy, in three cases: entries held with a read and a
  // push, the pending bad end set with a flit half written, and the buffer full
  // with its head stalled
  task automatic test_reset(input int edges, input bit pending, input bit stalled = 1'b0);
    flit_t next_flit;
    if (pending) begin
      push_whole('{data: 32'h0000_0c11, kind: KIND_HEAD});
      step();
      idle_inputs();
      ready = 1'b1;
      abort = 1'b1;
      step();
      idle_inputs();
      if (!valid || flit !== BAD_END) fail("pending end not set before the reset");
    end else if (stalled) begin
      for (int i = 0; i < DEPTH; i++) begin
        push_whole('{data: 32'h6b6b_0000 + i, kind: (i == 0) ? KIND_HEAD : KIND_BODY});
        step();
      end
      idle_inputs();
      if (!full) fail("buffer not full before the reset");
    end else begin
      push_whole('{data: 32'h0000_0a21, kind: KIND_HEAD});
      step();
      push_whole('{data: 32'h5a5a_0001, kind: KIND_BODY});
      step();
      push_whole('{data: 32'h5a5a_0002, kind: KIND_BODY});
      step();
    end

    if (stalled) begin
      // head offered and not taken up to the reset
      request_reset();
      step();
      idle_inputs();
    end else begin
      // a flit written, then a read and its push in the cycle before the first
      // reset edge; with the pending end only part of the flit is written
      assembly_word = 32'hc3c3_0003;
      assembly_bits = 0;
      while (assembly_bits < (pending ? 12 : FLIT_W)) begin
        idle_inputs();
        drive_bit();
        if (assembly_bits == (pending ? 12 : FLIT_W)) request_reset();
        step();
      end
      idle_inputs();
      ready     = 1'b1;
      push      = !pending;
      push_flit = '{data: 32'hc3c3_0003, kind: KIND_BODY};
    end
    reset_for(edges);

    // first cycle after reset: a read of the empty buffer and the first bit of a header
    next_flit = '{data: 32'h0000_0b32, kind: KIND_HEAD};
    assembly_word = next_flit.data;
    assembly_bits = 0;
    idle_inputs();
    ready = 1'b1;
    drive_bit();
    step();
    if (valid || count != 0) fail("buffer not empty in the first cycle after reset");
    while (assembly_bits < FLIT_W) begin
      idle_inputs();
      drive_bit();
      step();
    end
    idle_inputs();
    push      = 1'b1;
    push_flit = next_flit;
    step();
    idle_inputs();
    push_whole('{data: 32'h0, kind: KIND_END_GOOD});
    step();
    idle_inputs();
    if (count != 2) fail($sformatf("count %0d after two pushes past the reset", count));
    ready = 1'b1;
    while (valid) step();
    idle_inputs();
    step();
  endtask

  // directed: fill, retag the newest while full, drain
  task automatic test_fill_retag();
    for (int i = 0; i < DEPTH; i++) begin
      push_whole(random_flit());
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
    push_whole('{data: 32'h1234_5678, kind: KIND_HEAD});
    step();
    idle_inputs();
    ready = 1'b1;
    abort = 1'b1;
    count_last_read_abort++;
    step();
    idle_inputs();
    if (!valid || flit !== BAD_END) fail("pending end missing after last-read abort");
    // a new packet arriving behind the pending end
    push_whole('{data: 32'h0000_00aa, kind: KIND_HEAD});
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
    push_whole('{data: 32'h0000_0001, kind: KIND_BODY});
    abort = 1'b1;
    count_push_abort++;
    step();
    idle_inputs();
    ready = 1'b1;
    while (valid) step();
    idle_inputs();
    step();
  endtask

  // random traffic with legal aborts and flits cut short
  task automatic test_random();
    bit          open;
    bit          assembling;
    bit          cut;
    flit_t       next_flit;
    int unsigned wanted_bits;
    int unsigned cut_at;
    int unsigned ready_percent;
    open          = 1'b0;
    assembling    = 1'b0;
    ready_percent = 45;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      idle_inputs();
      // slow reads in some stretches, so that the buffer fills up
      if (i % 1000 == 0) ready_percent = ($urandom_range(1) != 0) ? 45 : 2;
      ready = ($urandom_range(99) < ready_percent);
      cut   = 1'b0;

      // a flit starts only while a slot is free
      if (!assembling && model_q.size() < DEPTH && $urandom_range(99) < 30) begin
        assembling     = 1'b1;
        assembly_word  = $urandom;
        assembly_bits  = 0;
        next_flit      = random_flit();
        next_flit.data = assembly_word;
        if (!open) next_flit.kind = KIND_HEAD;
        else if ($urandom_range(99) < 25) begin
          next_flit.kind = ($urandom_range(1) != 0) ? KIND_END_GOOD : KIND_END_BAD;
        end else next_flit.kind = KIND_BODY;
        // an end entry ignores any bits written into its slot
        wanted_bits = (next_flit.kind == KIND_HEAD || next_flit.kind == KIND_BODY) ?
            FLIT_W : $urandom_range(FLIT_W);
        cut_at = ($urandom_range(99) < 5) ? $urandom_range(FLIT_W - 1) : FLIT_W + 1;
      end

      if (assembling) begin
        if (assembly_bits == cut_at) begin
          cut = 1'b1;
        end else if (assembly_bits < wanted_bits) begin
          if ($urandom_range(99) < 80) drive_bit();
        end else if ($urandom_range(99) < 50) begin
          push      = 1'b1;
          push_flit = next_flit;
        end
      end

      // an abort needs a packet whose header entered and whose end did not,
      // and never a second pending end
      if (open && (cut || $urandom_range(
              999
          ) < 15) && !(push && push_flit.kind != KIND_BODY) &&
              !(model_pending && model_q.size() == 0 && !push)) begin
        abort = 1'b1;
      end
      if (cut && !abort && open) cut = 1'b0;

      if (cut) count_cut_flit++;
      if (push || abort || cut) assembling = 1'b0;
      if (push) open = (push_flit.kind == KIND_HEAD || push_flit.kind == KIND_BODY);
      if (abort) open = 1'b0;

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

  string test_name;
  int    reset_edges;

  initial begin
    cycle = 0;
    errors = 0;
    reads = 0;
    freed = 0;
    model_pending = 1'b0;
    idle_inputs();
    reset_edge = $test$plusargs("reset_at_edge");
    rst_n = 1'b0;
    if (reset_edge) begin
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
    end else begin
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end

    if ($value$plusargs("test=%s", test_name) && test_name == "unit_rx_fifo_reset") begin
      if (!$value$plusargs("reset_cycles=%d", reset_edges)) reset_edges = 1;
      test_reset(reset_edges, 1'b0);
      test_reset(reset_edges, 1'b1);
      test_reset(reset_edges, 1'b0, 1'b1);
      done = 1'b1;
      if (errors == 0) $display("PASS unit_rx_fifo_reset (%0d reset cycles)", reset_edges);
      else begin
        $display("FAIL unit_rx_fifo_reset: %0d errors, first: %s", errors, first_error);
        $fatal(1);
      end
      $finish;
    end

    test_fill_retag();
    test_last_read_abort();
    test_push_abort();
    test_random();

    $display(
        "rx_fifo: reads %0d freed %0d retags %0d pending %0d last-read aborts %0d full %0d push+abort %0d cut flits %0d",
        reads, freed, count_retag, count_pending, count_last_read_abort, count_full,
        count_push_abort, count_cut_flit);
    if (count_last_read_abort < 10 || count_full < 100 || count_pending < 10 ||
        count_push_abort < 10 || count_cut_flit < 10) begin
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
