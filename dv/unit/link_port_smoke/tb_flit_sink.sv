module tb_flit_sink
  import sbr_pkg::*;
(
    input  logic  i_clk,
    input  flit_t i_flit,
    input  logic  i_valid,
    output logic  o_ready
);

  typedef enum int {
    EXPECT_GOOD,
    EXPECT_STOMPED,
    EXPECT_ABORTED
  } outcome_e;

  // expected packets: flits as sent and how they must end
  flit_t       expect_flits  [$] [$];
  outcome_e    expect_outcome[$];

  flit_t       current       [$];
  int unsigned ready_pct;
  int unsigned packets;
  int unsigned errors;
  string       name;

  initial begin
    o_ready   = 1'b0;
    ready_pct = 100;
    packets   = 0;
    errors    = 0;
  end

  // outcome 0 good, 1 stomped trailer, 2 cut short with ABORT
  task automatic add(input flit_t flits[$], input int outcome);
    expect_flits.push_back(flits);
    expect_outcome.push_back(outcome_e'(outcome));
  endtask

  function automatic void check_packet();
    flit_t    sent[$];
    outcome_e outcome;
    flit_t    last;
    if (expect_flits.size() == 0) begin
      errors++;
      $display("ERROR %s: packet of %0d flits not expected", name, current.size());
      return;
    end
    sent    = expect_flits.pop_front();
    outcome = expect_outcome.pop_front();
    last    = current[$];
    case (outcome)
      EXPECT_GOOD, EXPECT_STOMPED: begin
        if (current.size() != sent.size()) begin
          errors++;
          $display("ERROR %s: packet %0d has %0d flits, sent %0d", name, packets, current.size(),
                   sent.size());
        end
        if (last.kind != ((outcome == EXPECT_GOOD) ? KIND_END_GOOD : KIND_END_BAD) ||
            (outcome == EXPECT_STOMPED && !last.data[END_TRAILER_SEEN_BIT])) begin
          errors++;
          $display("ERROR %s: packet %0d ends %s data %h", name, packets, last.kind.name(),
                   last.data);
        end
      end
      default: begin
        if (last.kind != KIND_END_BAD || last.data != '0 || current.size() > sent.size()) begin
          errors++;
          $display("ERROR %s: aborted packet %0d ends %s data %h", name, packets, last.kind.name(),
                   last.data);
        end
      end
    endcase
    // every flit ahead of the end must match what was sent
    for (int i = 0; i + 1 < current.size() && i + 1 < sent.size(); i++) begin
      if (current[i] != sent[i]) begin
        errors++;
        $display("ERROR %s: packet %0d flit %0d is %h/%s, sent %h/%s", name, packets, i,
                 current[i].data, current[i].kind.name(), sent[i].data, sent[i].kind.name());
      end
    end
    packets++;
    current.delete();
  endfunction

  always @(posedge i_clk) begin
    if (i_valid && o_ready) begin
      current.push_back(i_flit);
      if (i_flit.kind == KIND_END_GOOD || i_flit.kind == KIND_END_BAD) begin
        // an aborted packet may arrive as a lone END_BAD if its header was retagged
        check_packet();
      end
    end
    o_ready <= ($urandom_range(99) < ready_pct);
  end

endmodule
