module sbr_rx_fifo
  import sbr_pkg::*;
#(
    parameter int unsigned DEPTH = BUF_DEPTH
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_bit_write,
    input  logic       [$clog2(FLIT_W)-1:0] i_bit_index,
    input  logic                            i_bit,
    input  logic                            i_push,
    input  flit_kind_e                      i_push_kind,
    input  logic                            i_abort,
    output logic                            o_full,
    output flit_t                           o_flit,
    output logic                            o_valid,
    input  logic                            i_ready,
    output logic       [      CREDIT_W-1:0] o_count,
    output logic                            o_slot_freed
);

  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam logic [CREDIT_W-1:0] FULL_COUNT = CREDIT_W'(DEPTH);
  localparam logic [FLIT_W-1:0] END_BAD_DATA = FLIT_W'(1) << END_TRAILER_SEEN_BIT;

  // flit storage is not reset, it is never read before it is written
  logic       [  FLIT_W-1:0] data_r      [DEPTH];
  flit_kind_e                kind_r      [DEPTH];
  // Pointers carry a wrap bit above the slot number, so the occupancy is their
  // difference and needs no counter of its own.
  logic       [   PTR_W-1:0] write_ptr_r;
  logic       [   PTR_W-1:0] read_ptr_r;
  logic       [   PTR_W-1:0] used;
  logic       [CREDIT_W-1:0] count;
  logic       [CREDIT_W-1:0] count_nxt;
  logic                      pending_r;

  logic                      read;
  logic                      read_entry;
  logic                      write;
  logic                      word_write;
  logic       [  SLOT_W-1:0] read_slot;
  logic       [  SLOT_W-1:0] open_slot;
  logic       [  SLOT_W-1:0] write_slot;
  flit_kind_e                write_kind;
  logic       [  FLIT_W-1:0] write_data;

  assign used = write_ptr_r - read_ptr_r;
  assign count = CREDIT_W'(used);

  assign o_full = (count == FULL_COUNT);
  // nothing is offered while in reset, where the pointers may still be stale
  assign o_valid = i_rst_n && (pending_r || (count != '0));
  assign o_count = count;

  // the pending bad end is always older than any stored entry
  assign read_slot = SLOT_W'(read_ptr_r);
  assign o_flit.data = pending_r ? FLIT_CUT_END.data : data_r[read_slot];
  assign o_flit.kind = pending_r ? FLIT_CUT_END.kind : kind_r[read_slot];

  assign read = o_valid && i_ready;
  assign read_entry = read && !pending_r;
  assign o_slot_freed = read_entry;

  assign count_nxt = count + CREDIT_W'(i_push) - CREDIT_W'(read_entry);

  // An abort retags the newest entry that is still unread after this cycle,
  // and falls back to the pending flag when none is left (including the last
  // entry leaving in the same cycle). The bad end is written even then, into a
  // slot that is free by the next cycle, to keep the read out of the write
  // enables.
  assign open_slot = SLOT_W'(write_ptr_r);
  assign write = i_push || i_abort;
  assign write_slot = i_push ? open_slot : SLOT_W'(write_ptr_r - 1'b1);
  assign write_kind = i_abort ? FLIT_CUT_END.kind : i_push_kind;

  // header and payload data is already in the slot, an end entry takes its data from its kind
  assign word_write = i_abort ||
      (i_push && (i_push_kind == KIND_END_GOOD || i_push_kind == KIND_END_BAD));
  assign write_data = (i_abort || i_push_kind == KIND_END_GOOD) ? FLIT_CUT_END.data : END_BAD_DATA;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (i_bit_write && open_slot == SLOT_W'(slot)) begin
        data_r[slot][i_bit_index] <= i_bit;
      end
      if (word_write && write_slot == SLOT_W'(slot)) begin
        data_r[slot] <= write_data;
      end
      if (write && write_slot == SLOT_W'(slot)) begin
        kind_r[slot] <= write_kind;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      pending_r   <= 1'b0;
    end else begin
      if (i_push) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (read_entry) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      if (i_abort && count_nxt == '0) begin
        pending_r <= 1'b1;
      end else if (read && pending_r) begin
        pending_r <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && DEPTH < 2 ** CREDIT_W && DEPTH == 2 ** $clog2(DEPTH))
    else $error("depth must be a power of two from 2 that fits the count");
  end

  a_no_write_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  // bits only go to a free slot, and never in the cycle that slot is pushed
  a_bit_into_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bit_write |-> !o_full && !i_push);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= PTR_W'(DEPTH));

  a_valid_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid);

  // only an abort may change the head entry while it waits
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready && !i_abort |=> $stable(
      o_flit
  ));

  // an abort always has an open packet entry or an empty buffer to mark
  a_abort_has_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort |-> !(pending_r && count == '0 && !i_push));

  a_freed_on_entry_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_freed |-> read && !pending_r && count != '0);
`endif

endmodule
