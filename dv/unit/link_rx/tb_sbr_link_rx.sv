`timescale 1ns / 1ps

module tb_sbr_link_rx;
  import sbr_pkg::*;

  localparam real CLK_NS = 2.0;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned DRAIN_CYCLES = 200;
  localparam int unsigned PROBE_DELAY = 16;
  localparam int unsigned FULL_DELAY = 5;
  localparam int unsigned QUIET_HALVES = 120;
  localparam int NOISE_PPM = 2000;
  localparam int NOISE_PACKETS = 150;

  // line queue entries besides the half-bit levels 0 and 1
  localparam int ITEM_FULL_ON = 2;
  localparam int ITEM_FULL_OFF = 3;
  localparam int ITEM_FLIP = 4;
  localparam int ITEM_PROBE_DOWN = 5;
  localparam int ITEM_PROBE_LOCKED = 6;

  // trailer variants
  localparam int TRAILER_GOOD = 0;
  localparam int TRAILER_STOMP = 1;
  localparam int TRAILER_BAD = 2;

  // received symbol events, packed as {kind, id, free}
  localparam int EV_TOKEN = 1;
  localparam int EV_RREQ = 2;
  localparam int EV_XOFF = 3;
  localparam int EV_XON = 4;
  localparam int EV_RESYNC = 5;
  localparam int EV_RACK = 6;

  // model packet states
  localparam int M_OUTSIDE = 0;
  localparam int M_DISCARD = 1;
  localparam int M_PACKET = 2;
  localparam int M_WAIT_END = 3;

  logic                            clk;
  logic                            rst_n;
  logic                            rx;
  logic                            buf_full;
  logic                            bit_write;
  logic       [$clog2(FLIT_W)-1:0] bit_index;
  logic                            flit_bit;
  logic                            push;
  flit_kind_e                      push_kind;
  flit_t                           push_flit;
  logic                            abort;
  logic                            token_return;
  logic                            rx_token;
  logic                            rx_rreq;
  logic                            rx_xoff;
  logic                            rx_xon;
  logic                            rx_resync;
  logic                            rx_resync_id;
  logic                            rx_rack;
  logic                            rx_rack_id;
  logic       [   RACK_FREE_W-1:0] rx_rack_free;
  logic                            frame_error;
  logic                            crc_error;
  logic                            stomped;
  logic                            locked;

  sbr_link_rx dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx          (rx),
      .o_bit_write   (bit_write),
      .o_bit_index   (bit_index),
      .o_bit         (flit_bit),
      .o_push        (push),
      .o_push_kind   (push_kind),
      .o_abort       (abort),
      .i_buf_full    (buf_full),
      .o_token_return(token_return),
      .o_rx_token    (rx_token),
      .o_rx_rreq     (rx_rreq),
      .o_rx_xoff     (rx_xoff),
      .o_rx_xon      (rx_xon),
      .o_rx_resync   (rx_resync),
      .o_rx_resync_id(rx_resync_id),
      .o_rx_rack     (rx_rack),
      .o_rx_rack_id  (rx_rack_id),
      .o_rx_rack_free(rx_rack_free),
      .o_frame_error (frame_error),
      .o_crc_error   (crc_error),
      .o_stomped     (stomped),
      .o_locked      (locked)
  );

  initial clk = 1'b0;
  always #(CLK_NS / 2.0) clk = ~clk;

  // random numbers
  // A private xorshift keeps the stimulus identical across simulators.
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  // failure bookkeeping
  string test_name;
  int    errors;
  string first_error;

  // the run goes on after a mismatch and $fatal ends it with the verdict
  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("%0t mismatch: %s", $time, msg);
  endfunction

  // crc from the packet format
  function automatic logic [15:0] crc_step(logic [15:0] crc, logic data);
    /*verilator no_inline_task*/
    logic feedback;
    feedback = crc[15] ^ data;
    return {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
  endfunction

  function automatic logic [15:0] crc_word(logic [15:0] crc, logic [31:0] word);
    /*verilator no_inline_task*/
    logic [15:0] value;
    value = crc;
    /*verilator unroll_disable*/
    for (int i = 0; i < 32; i++) value = crc_step(value, word[i]);
    return value;
  endfunction

  function automatic bit info_assigned(logic [4:0] info);
    if (info inside {5'h01, 5'h02, 5'h03, 5'h04, 5'h06, 5'h07, 5'h08, 5'h09, 5'h0a, 5'h0b})
      return 1;
    if (info inside {[5'h10 : 5'h14], [5'h18 : 5'h1c]}) return 1;
    return 0;
  endfunction

  function automatic bit info_boundary(logic [4:0] info);
    return info inside {5'h01, 5'h02, 5'h03, 5'h04, 5'h06, 5'h07};
  endfunction

  // expected and seen results
  logic [34:0] exp_buf    [$];  // {abort, kind, data}
  logic [34:0] act_buf    [$];
  int          exp_sym    [$];
  int          act_sym    [$];
  int          exp_tokens;
  int          act_tokens;
  int          exp_frame;
  int          act_frame;
  int          exp_crc;
  int          act_crc;
  int          exp_stomp;
  int          act_stomp;

  function automatic logic [34:0] buf_entry(bit is_abort, flit_kind_e kind, logic [31:0] data);
    return {is_abort, kind, data};
  endfunction

  // receiver model
  bit          model_on;
  int          m_lock;
  int          m_gap;
  int          m_state;
  int          m_index;
  int          m_len;
  int          m_nbits;
  logic [31:0] m_word;
  logic [15:0] m_crc;
  bit          m_full;

  // decoder model
  localparam int D_HUNT = 0;
  localparam int D_DATA = 1;
  localparam int D_CODE = 2;

  int         d_mode;
  logic       d_level;
  int         d_run;
  bit         d_run_seen;
  logic [3:0] d_halves;
  int         d_count;
  logic [5:0] d_code;
  int         d_code_bits;

  function automatic void model_reset();
    m_lock      = 0;
    m_gap       = 10_000;
    m_state     = M_DISCARD;
    m_index     = 0;
    m_len       = 0;
    m_nbits     = 0;
    m_crc       = 16'hffff;
    d_mode      = D_HUNT;
    d_level     = 1'b0;
    d_run       = 1000;
    d_run_seen  = 1'b0;
    d_count     = 0;
    d_code_bits = 0;
  endfunction

  function automatic bit model_header_in();
    return m_state == M_PACKET && m_index > 0;
  endfunction

  function automatic void model_push(flit_kind_e kind, logic [31:0] data);
    exp_buf.push_back(buf_entry(1'b0, kind, data));
  endfunction

  function automatic void model_abort();
    exp_buf.push_back(buf_entry(1'b1, KIND_HEAD, 32'h0));
  endfunction

  function automatic void model_frame_error();
    exp_frame++;
    if (model_header_in()) model_abort();
    m_state = M_DISCARD;
    m_nbits = 0;
  endfunction

  // loss of lock after 32 bit times without a valid bit or symbol
  function automatic void model_lock_timer();
    if (m_gap >= 2 * DOWN_BIT_TIMES && m_lock != 0) begin
      if (m_lock == LOCK_SYMBOLS && (m_state == M_PACKET || m_state == M_WAIT_END))
        model_frame_error();
      m_lock  = 0;
      m_state = M_DISCARD;
      m_nbits = 0;
    end
  endfunction

  function automatic void model_flit();
    m_nbits = 0;
    if (m_full) begin
      exp_tokens++;
      model_frame_error();
    end else if (m_index == 0) begin
      if (int'(m_word[23:20]) > MAX_PAYLOAD) begin
        exp_tokens++;
        model_frame_error();
      end else begin
        model_push(KIND_HEAD, m_word);
        m_len   = int'(m_word[23:20]);
        m_index = 1;
      end
    end else if (m_index <= m_len) begin
      model_push(KIND_BODY, m_word);
      m_index++;
    end else begin
      if (m_word == {16'h0, m_crc}) begin
        model_push(KIND_END_GOOD, 32'h0);
      end else if (m_word == {16'h0, ~m_crc}) begin
        model_push(KIND_END_BAD, 32'h1);
        exp_stomp++;
      end else begin
        model_push(KIND_END_BAD, 32'h1);
        exp_crc++;
      end
      m_state = M_WAIT_END;
    end
  endfunction

  function automatic void model_bit(logic value);
    m_gap = 0;
    if (m_lock != LOCK_SYMBOLS) return;
    case (m_state)
      M_DISCARD: begin
        m_nbits++;
        if (m_nbits == FLIT_BITS) begin
          exp_tokens++;
          m_nbits = 0;
        end
      end
      M_PACKET: begin
        m_word[m_nbits] = value;
        if (m_index == 0 || m_index <= m_len) m_crc = crc_step(m_crc, value);
        m_nbits++;
        if (m_nbits == FLIT_BITS) model_flit();
      end
      default: begin
        model_frame_error();
        m_nbits = 1;
      end
    endcase
  endfunction

  function automatic void model_violation();
    if (m_lock == LOCK_SYMBOLS) model_frame_error();
    else m_lock = 0;
  endfunction

  function automatic void model_symbol(logic [4:0] info, bit parity_good);
    bit valid;
    valid = parity_good && info_assigned(info);
    if (m_lock != LOCK_SYMBOLS) begin
      if (valid) begin
        m_lock++;
        m_gap = 0;
      end else begin
        m_lock = 0;
      end
      return;
    end
    if (!valid) begin
      model_frame_error();
      return;
    end
    m_gap = 0;

    case (info)
      SYM_TOKEN: exp_sym.push_back(EV_TOKEN << 4);
      SYM_RREQ: exp_sym.push_back(EV_RREQ << 4);
      SYM_XOFF: exp_sym.push_back(EV_XOFF << 4);
      SYM_XON: exp_sym.push_back(EV_XON << 4);
      SYM_RESYNC0, SYM_RESYNC1: exp_sym.push_back((EV_RESYNC << 4) | (int'(info[0]) << 3));
      default: if (info[4]) exp_sym.push_back((EV_RACK << 4) | int'(info[3:0]));
    endcase
    if (!info_boundary(info)) return;

    case (m_state)
      M_PACKET: begin
        if (m_nbits != 0 || info == SYM_START || info == SYM_END) model_frame_error();
        else if (info == SYM_ABORT) begin
          if (model_header_in()) model_abort();
          m_state = M_OUTSIDE;
        end
      end
      M_WAIT_END: begin
        if (info == SYM_END) m_state = M_OUTSIDE;
        else model_frame_error();
      end
      M_OUTSIDE: begin
        if (info == SYM_END) model_frame_error();
      end
      default: ;
    endcase
    m_nbits = 0;
    if (info == SYM_START) begin
      m_state = M_PACKET;
      m_index = 0;
      m_crc   = 16'hffff;
    end
  endfunction

  // After a violation no further violation counts until the decoder is aligned
  // again, by a sync or by an edge after two equal half-bits. The two half-bits
  // must follow an edge seen after the violation, because the run that held the
  // violation may end on a bit boundary.
  function automatic void model_decode_violation();
    d_mode     = D_HUNT;
    d_run_seen = 1'b0;
    model_violation();
  endfunction

  function automatic void model_hunt(logic level, bit changed);
    if (!changed) return;
    if (!level && d_run >= 3 && d_run <= 4) begin
      d_mode      = D_CODE;
      d_count     = 0;
      d_code_bits = 0;
    end else if (d_run_seen && d_run == 2) begin
      d_mode  = D_DATA;
      d_count = 0;
      model_bit(level);
    end
  endfunction

  // aligned: halves counted from the bit boundary
  function automatic void model_aligned(logic level);
    d_halves[d_count] = level;
    d_count++;
    case (d_count)
      1: ;
      2: begin
        if (d_halves[0] != d_halves[1]) begin
          d_count = 0;
          if (d_mode == D_DATA) begin
            model_bit(level);
          end else begin
            d_code[d_code_bits] = level;
            d_code_bits++;
            if (d_code_bits == CODE_BITS) begin
              d_mode = D_DATA;
              model_symbol(d_code[4:0], ~^d_code);
            end
          end
        end else if (!level) begin
          model_decode_violation();
        end
      end
      3: if (!level) model_decode_violation();
      default: begin
        if (level) begin
          model_decode_violation();
        end else begin
          // a sync cuts the code word in progress, which is a code error
          if (d_mode == D_CODE) model_symbol(5'h00, 1'b0);
          d_mode      = D_CODE;
          d_count     = 0;
          d_code_bits = 0;
        end
      end
    endcase
  endfunction

  // one half-bit as the driver puts it on the line, decided at its leading edge
  function automatic void model_half(logic level);
    bit changed;
    if (!model_on) return;
    model_lock_timer();
    changed = (level != d_level);
    if (d_mode == D_HUNT) model_hunt(level, changed);
    else model_aligned(level);
    if (changed) begin
      d_run      = 1;
      d_run_seen = 1'b1;
    end else begin
      d_run++;
    end
    d_level = level;
    m_gap++;
  endfunction

  // line encoder
  int line_q[$];
  real half_ns;
  real phase_ns;
  bit fill_idle;
  bit flip_next;
  int flip_ppm;
  int flips;

  function automatic void enc_half(logic level);
    line_q.push_back(int'(level));
  endfunction

  // ieee 802.3: a zero is high then low, a one is low then high
  function automatic void enc_bit(logic value);
    enc_half(~value);
    enc_half(value);
  endfunction

  function automatic void enc_sync();
    enc_half(1'b1);
    enc_half(1'b1);
    enc_half(1'b1);
    enc_half(1'b0);
  endfunction

  function automatic void send_bit(logic value);
    enc_bit(value);
  endfunction

  function automatic void send_code(logic [5:0] code);
    enc_sync();
    /*verilator unroll_disable*/
    for (int i = 0; i < CODE_BITS; i++) enc_bit(code[i]);
  endfunction

  function automatic void send_symbol(logic [4:0] info);
    send_code({^info, info});
  endfunction

  // a bit with two low halves, seen as a violation at its mid-bit
  function automatic void send_violation();
    enc_half(1'b0);
    enc_half(1'b0);
  endfunction

  function automatic void send_quiet(int halves);
    /*verilator unroll_disable*/
    for (int i = 0; i < halves; i++) enc_half(1'b0);
  endfunction

  function automatic void send_full(bit value);
    line_q.push_back(value ? ITEM_FULL_ON : ITEM_FULL_OFF);
  endfunction

  function automatic void send_probe(bit expect_locked);
    line_q.push_back(expect_locked ? ITEM_PROBE_LOCKED : ITEM_PROBE_DOWN);
  endfunction

  function automatic void send_flip();
    line_q.push_back(ITEM_FLIP);
  endfunction

  // a flit with an optional symbol before bit insert_at
  function automatic void send_flit(logic [31:0] word, int insert_at = -1,
                                    logic [4:0] info = SYM_TOKEN);
    /*verilator unroll_disable*/
    for (int i = 0; i < FLIT_BITS; i++) begin
      if (i == insert_at) send_symbol(info);
      send_bit(word[i]);
    end
  endfunction

  // packets sent, for the delivery check
  logic [31:0] sent_words[$];
  int          sent_first[$];
  int          sent_count[$];

  function automatic logic [31:0] make_header(int length);
    logic [31:0] header;
    header = rnd();
    header[23:20] = 4'(length);
    return header;
  endfunction

  // START, header, payload, trailer, END with one optional symbol inside a flit
  function automatic void send_packet(int length, int trailer_kind = TRAILER_GOOD,
                                      int insert_flit = -1, int insert_at = 0,
                                      logic [4:0] insert_info = SYM_TOKEN);
    logic [31:0] words[$];
    logic [15:0] crc;
    logic [31:0] trailer;
    words.push_back(make_header(length));
    for (int i = 0; i < length; i++) words.push_back(rnd());
    crc = 16'hffff;
    foreach (words[i]) crc = crc_word(crc, words[i]);
    case (trailer_kind)
      TRAILER_GOOD: trailer = {16'h0, crc};
      TRAILER_STOMP: trailer = {16'h0, ~crc};
      default: trailer = {16'h0, crc ^ 16'h0100};
    endcase
    sent_first.push_back(sent_words.size());
    sent_count.push_back(words.size());
    foreach (words[i]) sent_words.push_back(words[i]);
    words.push_back(trailer);

    send_symbol(SYM_START);
    foreach (words[i]) begin
      if (i == insert_flit) send_flit(words[i], insert_at, insert_info);
      else send_flit(words[i]);
    end
    send_symbol(SYM_END);
  endfunction

  // edge jitter, from its own generator so the packet stream stays the same
  real jitter_ns;
  real edge_shift_ns;
  int unsigned jitter_state = 32'h2545_f491;

  function automatic int unsigned jitter_rnd();
    jitter_state = jitter_state ^ (jitter_state << 13);
    jitter_state = jitter_state ^ (jitter_state >> 17);
    jitter_state = jitter_state ^ (jitter_state << 5);
    return jitter_state;
  endfunction

  // line driver with its own bit clock
  // The half-bit delay is real-valued and never zero.
  /* verilator lint_off ZERODLY */
  int probe_due;
  bit probe_expect;
  int full_due;
  bit full_value;

  initial begin : driver
    int   item;
    logic level;
    rx        = 1'b0;
    buf_full  = 1'b0;
    flip_next = 1'b0;
    probe_due = 0;
    full_due  = 0;
    forever begin
      if (phase_ns > 0.0) begin
        #(phase_ns);
        phase_ns = 0.0;
      end
      if (line_q.size() == 0 && fill_idle) send_symbol(SYM_IDLE);
      if (line_q.size() == 0) begin
        rx = 1'b0;
        #(half_ns);
      end else begin
        item = line_q.pop_front();
        case (item)
          0, 1: begin
            level = item[0];
            model_half(level);
            if (flip_next || (flip_ppm != 0 && (rnd() % 1_000_000) < flip_ppm)) begin
              level = ~level;
              flip_next = 1'b0;
              flips++;
            end
            if (jitter_ns > 0.0) begin
              edge_shift_ns = jitter_ns * real'(jitter_rnd() % 1000) / 1000.0;
              #(edge_shift_ns);
              rx = level;
              #(half_ns - edge_shift_ns);
            end else begin
              rx = level;
              #(half_ns);
            end
          end
          ITEM_FULL_ON, ITEM_FULL_OFF: begin
            m_full     = (item == ITEM_FULL_ON);
            full_value = (item == ITEM_FULL_ON);
            full_due   = FULL_DELAY;
          end
          ITEM_FLIP: flip_next = 1'b1;
          default: begin
            probe_expect = (item == ITEM_PROBE_LOCKED);
            probe_due    = PROBE_DELAY;
          end
        endcase
      end
    end
  end
  /* verilator lint_on ZERODLY */

  // The full flag follows its place on the line by a few cycles. It changes
  // after the last bit of the flit before it and ahead of the first bit of the
  // next flit, where the receiver samples it.
  always @(posedge clk) begin
    if (full_due > 0) begin
      full_due <= full_due - 1;
      if (full_due == 1) buf_full <= full_value;
    end
  end

  always @(posedge clk) begin
    if (probe_due > 0) begin
      probe_due <= probe_due - 1;
      if (probe_due == 1 && locked !== probe_expect) begin
        fail($sformatf("lock probe at %0t: expected %0d, seen %0d", $time, probe_expect, locked));
      end
    end
  end

  // The receiver writes header and payload bits into the open buffer slot.
  // The monitor assembles them as the buffer does and checks that every
  // stored flit had all of its bits written in order. End entries take their
  // data from their kind.
  logic [31:0] mon_word;
  int          mon_bits;

  always_comb begin
    push_flit.kind = push_kind;
    case (push_kind)
      KIND_END_GOOD: push_flit.data = 32'h0;
      KIND_END_BAD:  push_flit.data = 32'h1;
      default:       push_flit.data = mon_word;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mon_bits <= 0;
    end else begin
      if (bit_write) begin
        if (bit_index != 5'd0 && int'(bit_index) != mon_bits) begin
          fail($sformatf("flit bit %0d written at %0t after %0d bits", bit_index, $time, mon_bits));
        end
        if (buf_full && bit_index == 5'd0)
          fail($sformatf("flit started at %0t with the buffer full", $time));
        if (push) fail($sformatf("flit bit written at %0t with a push", $time));
        mon_word[bit_index] <= flit_bit;
        mon_bits <= int'(bit_index) + 1;
      end
      if (push) begin
        if ((push_kind == KIND_HEAD || push_kind == KIND_BODY) && mon_bits != FLIT_BITS) begin
          fail($sformatf("flit pushed at %0t after %0d bits", $time, mon_bits));
        end
        mon_bits <= 0;
      end
    end
  end

  // output monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (push) act_buf.push_back(buf_entry(1'b0, push_flit.kind, push_flit.data));
      if (abort) act_buf.push_back(buf_entry(1'b1, KIND_HEAD, 32'h0));
      if (token_return) act_tokens++;
      if (frame_error) act_frame++;
      if (crc_error) act_crc++;
      if (stomped) act_stomp++;
      if (rx_token) act_sym.push_back(EV_TOKEN << 4);
      if (rx_rreq) act_sym.push_back(EV_RREQ << 4);
      if (rx_xoff) act_sym.push_back(EV_XOFF << 4);
      if (rx_xon) act_sym.push_back(EV_XON << 4);
      if (rx_resync) act_sym.push_back((EV_RESYNC << 4) | (int'(rx_resync_id) << 3));
      if (rx_rack) act_sym.push_back((EV_RACK << 4) | (int'(rx_rack_id) << 3) | int'(rx_rack_free));
    end
  end

  // delivery check: every END_GOOD packet is one that was sent, in order
  flit_t pc_flits[$];
  bit    pc_open;
  int    pc_next;
  int    pc_good;

  function automatic bit sent_match(int index);
    if (sent_count[index] != pc_flits.size()) return 0;
    for (int i = 0; i < sent_count[index]; i++) begin
      if (sent_words[sent_first[index]+i] != pc_flits[i].data) return 0;
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pc_open = 1'b0;
      pc_flits.delete();
    end
    if (rst_n && abort) begin
      if (!pc_open) fail($sformatf("abort at %0t with no open packet", $time));
      pc_open = 1'b0;
      pc_flits.delete();
    end
    if (rst_n && push) begin
      case (push_flit.kind)
        KIND_HEAD: begin
          if (pc_open) fail($sformatf("header at %0t inside an open packet", $time));
          pc_open = 1'b1;
          pc_flits.delete();
          pc_flits.push_back(push_flit);
        end
        KIND_BODY: begin
          if (!pc_open) fail($sformatf("payload at %0t outside a packet", $time));
          pc_flits.push_back(push_flit);
        end
        default: begin
          if (!pc_open) begin
            fail($sformatf("packet end at %0t outside a packet", $time));
          end else if (pc_flits.size() != int'(pc_flits[0].data[23:20]) + 1) begin
            fail($sformatf("packet at %0t ends after %0d flits", $time, pc_flits.size()));
          end else if (push_flit.kind == KIND_END_GOOD) begin
            int found;
            found = -1;
            for (int j = pc_next; j < sent_count.size() && found < 0; j++) begin
              if (sent_match(j)) found = j;
            end
            if (found < 0)
              fail($sformatf("END_GOOD at %0t carries data that was never sent", $time));
            else pc_next = found + 1;
            pc_good++;
          end
          pc_open = 1'b0;
        end
      endcase
    end
  end

  // checkpoints
  function automatic string entry_text(logic [34:0] entry);
    flit_kind_e kind;
    if (entry[34]) return "abort";
    kind = flit_kind_e'(entry[33:32]);
    return $sformatf("%s %08h", kind.name(), entry[31:0]);
  endfunction

  function automatic void clear_results();
    exp_buf.delete();
    act_buf.delete();
    exp_sym.delete();
    act_sym.delete();
    exp_tokens = 0;
    act_tokens = 0;
    exp_frame  = 0;
    act_frame  = 0;
    exp_crc    = 0;
    act_crc    = 0;
    exp_stomp  = 0;
    act_stomp  = 0;
  endfunction

  task automatic wait_drain();
    while (line_q.size() != 0) @(posedge clk);
    repeat (DRAIN_CYCLES) @(posedge clk);
  endtask

  int checks;

  task automatic checkpoint(string name);
    wait_drain();
    checks++;
    if (exp_buf.size() != act_buf.size()) begin
      fail($sformatf(
           "%s: %0d buffer events expected, %0d seen", name, exp_buf.size(), act_buf.size()));
    end
    for (int i = 0; i < exp_buf.size() && i < act_buf.size(); i++) begin
      if (exp_buf[i] !== act_buf[i]) begin
        fail($sformatf(
             "%s: buffer event %0d expected %s, seen %s",
             name,
             i,
             entry_text(
                 exp_buf[i]
             ),
             entry_text(
                 act_buf[i]
             )
             ));
        break;
      end
    end
    if (exp_sym.size() != act_sym.size()) begin
      fail($sformatf(
           "%s: %0d symbol events expected, %0d seen", name, exp_sym.size(), act_sym.size()));
    end
    for (int i = 0; i < exp_sym.size() && i < act_sym.size(); i++) begin
      if (exp_sym[i] != act_sym[i]) begin
        fail($sformatf(
             "%s: symbol event %0d expected %02h, seen %02h", name, i, exp_sym[i], act_sym[i]));
        break;
      end
    end
    if (exp_tokens != act_tokens) begin
      fail($sformatf("%s: %0d token returns expected, %0d seen", name, exp_tokens, act_tokens));
    end
    if (exp_frame != act_frame) begin
      fail($sformatf("%s: %0d framing errors expected, %0d seen", name, exp_frame, act_frame));
    end
    if (exp_crc != act_crc || exp_stomp != act_stomp) begin
      fail($sformatf(
           "%s: crc/stomp expected %0d/%0d, seen %0d/%0d",
           name,
           exp_crc,
           exp_stomp,
           act_crc,
           act_stomp
           ));
    end
    if (locked !== (m_lock == LOCK_SYMBOLS)) begin
      fail($sformatf("%s: lock expected %0d, seen %0d", name, m_lock == LOCK_SYMBOLS, locked));
    end
    clear_results();
  endtask

  // line held low until the receiver is down, then a new rate and phase
  task automatic restart_line(real offset);
    send_quiet(QUIET_HALVES / 2);
    wait_drain();
    half_ns  = CYCLES_PER_HALF * CLK_NS * (1.0 + offset);
    phase_ns = CLK_NS * real'(rnd_range(1, 1000)) / 100.0;
    send_quiet(QUIET_HALVES / 2);
    wait_drain();
    clear_results();
    model_reset();
    send_symbol(SYM_IDLE);
    send_symbol(SYM_IDLE);
    checkpoint("relock");
  endtask

  // directed cases
  task automatic test_lock();
    send_quiet(QUIET_HALVES);
    send_probe(1'b0);
    send_symbol(SYM_IDLE);
    send_probe(1'b0);
    send_code({1'b0, SYM_TOKEN});
    send_symbol(SYM_IDLE);
    send_probe(1'b0);
    send_symbol(SYM_TOKEN);
    send_probe(1'b1);
    send_symbol(SYM_TOKEN);
    checkpoint("lock after two valid symbols");

    // data bits alone keep the lock
    send_symbol(SYM_START);
    send_flit(make_header(8));
    for (int i = 0; i < 4; i++) send_flit(rnd());
    send_probe(1'b1);
    send_symbol(SYM_ABORT);
    checkpoint("lock held by data bits");

    // loss of lock inside a packet after the header is stored
    send_symbol(SYM_START);
    send_flit(make_header(2));
    send_flit(rnd());
    send_quiet(QUIET_HALVES);
    send_probe(1'b0);
    send_symbol(SYM_IDLE);
    send_symbol(SYM_IDLE);
    send_probe(1'b1);
    checkpoint("loss of lock inside a packet");

    // data after a violation re-aligns the decoder and holds the lock
    send_symbol(SYM_START);
    send_flit(make_header(3));
    for (int i = 0; i < 3; i++) send_bit(1'b1);
    send_violation();
    for (int i = 0; i < 28 + 32 * 2; i++) send_bit(rnd() % 2 == 1);
    send_symbol(SYM_END);
    send_probe(1'b1);
    send_symbol(SYM_IDLE);
    send_probe(1'b1);
    send_packet(1);
    checkpoint("re-alignment on data after a violation");

    // a violation that ends on an edge, then ones, which never show two equal
    // half-bits, so the hunt ends in loss of lock
    send_symbol(SYM_START);
    send_flit(make_header(3));
    send_bit(1'b0);
    enc_half(1'b1);
    enc_half(1'b1);
    for (int i = 0; i < 28 + 32 * 2; i++) send_bit(1'b1);
    send_symbol(SYM_END);
    send_probe(1'b0);
    send_symbol(SYM_IDLE);
    send_probe(1'b1);
    send_packet(1);
    checkpoint("loss of lock while hunting");
  endtask

  task automatic test_symbols();
    logic [4:0] info;
    send_symbol(SYM_TOKEN);
    send_symbol(SYM_RREQ);
    send_symbol(SYM_XOFF);
    send_symbol(SYM_XON);
    send_symbol(SYM_RESYNC0);
    send_symbol(SYM_RESYNC1);
    for (int id = 0; id < 2; id++) begin
      for (int free = 0; free <= BUF_DEPTH; free++) send_symbol(sym_rack(id[0], 3'(free)));
    end
    send_symbol(SYM_IDLE);
    send_symbol(SYM_ABORT);
    checkpoint("every valid symbol");

    // a valid symbol after each bad one keeps the lock
    for (int i = 0; i < 32; i++) begin
      info = 5'(i);
      if (!info_assigned(info)) begin
        send_symbol(info);
        send_symbol(SYM_XON);
      end
    end
    send_code({1'b1, 5'h00});
    send_symbol(SYM_IDLE);
    send_code({1'b0, SYM_START});
    send_symbol(SYM_IDLE);
    send_code({1'b1, sym_rack(1'b1, 3'd3)});
    send_symbol(SYM_IDLE);
    checkpoint("unassigned codes and parity errors");

    // bad symbols alone do not hold the lock; the violation moves the fourth
    // bad symbol clear of the 32 bit-time edge at either rate offset
    send_violation();
    for (int i = 0; i < 6; i++) send_code({1'b0, SYM_TOKEN});
    send_probe(1'b0);
    send_symbol(SYM_IDLE);
    send_symbol(SYM_IDLE);
    send_probe(1'b1);
    checkpoint("lock lost over bad symbols");

    send_packet(0);
    send_symbol(SYM_END);
    send_symbol(SYM_END);
    send_packet(0);
    checkpoint("END outside a packet");
  endtask

  task automatic test_packets();
    send_packet(0);
    send_packet(MAX_PAYLOAD);
    send_packet(3, TRAILER_STOMP);
    send_packet(2, TRAILER_BAD);
    send_packet(0, TRAILER_STOMP);
    send_packet(1);
    checkpoint("good, stomped and bad packets");

    // inserted symbols inside flits and symbols between flits
    send_packet(2, TRAILER_GOOD, 0, 5, SYM_TOKEN);
    send_packet(2, TRAILER_GOOD, 1, 31, sym_rack(1'b1, 3'd4));
    send_packet(1, TRAILER_GOOD, 2, 1, SYM_XOFF);
    send_packet(0, TRAILER_GOOD, 0, 16, SYM_RREQ);
    send_packet(MAX_PAYLOAD, TRAILER_GOOD, 4, 0, SYM_XON);
    send_symbol(SYM_START);
    send_flit(make_header(1), 7, SYM_TOKEN);
    send_symbol(SYM_IDLE);
    send_symbol(SYM_RESYNC1);
    send_flit(rnd(), 12, sym_rack(1'b0, 3'd0));
    send_symbol(SYM_TOKEN);
    send_flit(rnd());
    send_symbol(SYM_XON);
    send_symbol(SYM_END);
    checkpoint("inserted symbols");

    // ABORT at a flit boundary ends the packet without an error
    send_symbol(SYM_START);
    send_flit(make_header(4));
    send_flit(rnd());
    send_symbol(SYM_ABORT);
    send_symbol(SYM_START);
    send_flit(make_header(4));
    send_symbol(SYM_ABORT);
    send_symbol(SYM_START);
    send_symbol(SYM_ABORT);
    send_packet(0);
    checkpoint("abort");
  endtask

  task automatic test_framing();
    // violation inside a payload flit and inside a header flit
    send_symbol(SYM_START);
    send_flit(make_header(3));
    for (int i = 0; i < 10; i++) send_bit(rnd() % 2 == 1);
    send_violation();
    for (int i = 0; i < 21; i++) send_bit(rnd() % 2 == 1);
    send_symbol(SYM_IDLE);
    for (int i = 0; i < 2 * FLIT_BITS; i++) send_bit(rnd() % 2 == 1);
    send_symbol(SYM_END);
    send_symbol(SYM_START);
    for (int i = 0; i < 20; i++) send_bit(rnd() % 2 == 1);
    send_violation();
    for (int i = 0; i < 11; i++) send_bit(rnd() % 2 == 1);
    send_symbol(SYM_END);
    send_packet(1);
    checkpoint("violation inside a flit");

    // violation and parity error inside an inserted symbol
    send_symbol(SYM_START);
    send_flit(make_header(1));
    for (int i = 0; i < 6; i++) send_bit(rnd() % 2 == 1);
    enc_sync();
    enc_bit(1'b0);
    enc_bit(1'b0);
    enc_half(1'b0);
    enc_half(1'b0);
    for (int i = 0; i < 3; i++) send_bit(1'b1);
    for (int i = 6; i < FLIT_BITS; i++) send_bit(rnd() % 2 == 1);
    send_symbol(SYM_RESYNC0);
    send_flit(rnd());
    send_symbol(SYM_END);
    send_symbol(SYM_START);
    send_flit(make_header(1));
    for (int i = 0; i < 9; i++) send_bit(rnd() % 2 == 1);
    send_code({1'b0, SYM_TOKEN});
    for (int i = 9; i < FLIT_BITS; i++) send_bit(rnd() % 2 == 1);
    send_flit(rnd());
    send_symbol(SYM_END);
    send_packet(0);
    checkpoint("violation and parity error inside a symbol");

    // a sync that cuts a code word after its first bit is a code error, and
    // the symbol it starts decodes normally
    send_symbol(SYM_START);
    send_flit(make_header(1));
    for (int i = 0; i < 5; i++) send_bit(rnd() % 2 == 1);
    enc_sync();
    enc_bit(1'b1);
    send_symbol(SYM_TOKEN);
    for (int i = 5; i < FLIT_BITS; i++) send_bit(rnd() % 2 == 1);
    send_flit(rnd());
    send_symbol(SYM_END);
    enc_sync();
    enc_bit(1'b1);
    send_symbol(SYM_IDLE);
    send_packet(0);
    checkpoint("code word cut by a sync");

    // length above the maximum
    send_symbol(SYM_START);
    send_flit(make_header(MAX_PAYLOAD + 1));
    for (int i = 0; i < MAX_PAYLOAD + 2; i++) send_flit(rnd());
    send_symbol(SYM_END);
    send_symbol(SYM_START);
    send_flit(make_header(15));
    send_symbol(SYM_ABORT);
    send_packet(2);
    checkpoint("length above the maximum");

    // START inside a packet, before and after the header
    send_symbol(SYM_START);
    send_flit(make_header(2));
    send_flit(rnd());
    send_packet(1);
    send_symbol(SYM_START);
    send_packet(0);
    send_symbol(SYM_START);
    send_flit(make_header(1));
    send_flit(rnd());
    for (int i = 0; i < 5; i++) send_bit(1'b0);
    send_packet(1);
    checkpoint("START inside a packet");

    // END before the trailer, END inside a flit, boundary symbols inside a flit
    send_symbol(SYM_START);
    send_flit(make_header(2));
    send_flit(rnd());
    send_symbol(SYM_END);
    send_symbol(SYM_START);
    send_flit(make_header(0));
    for (int i = 0; i < 17; i++) send_bit(1'b1);
    send_symbol(SYM_END);
    send_symbol(SYM_START);
    for (int i = 0; i < 3; i++) send_bit(1'b0);
    send_symbol(SYM_IDLE);
    send_symbol(SYM_START);
    send_flit(make_header(0), 30, SYM_RESYNC1);
    send_symbol(SYM_START);
    send_flit(make_header(1));
    send_flit(rnd(), 4, SYM_ABORT);
    send_packet(0);
    checkpoint("END and boundary symbols in the wrong place");

    // after the trailer only END may follow
    send_symbol(SYM_START);
    send_flit(make_header(0));
    send_flit(32'h0);
    for (int i = 0; i < 40; i++) send_bit(rnd() % 2 == 1);
    send_symbol(SYM_END);
    send_packet(0);
    send_symbol(SYM_START);
    send_flit(make_header(0));
    send_flit(32'h0);
    send_symbol(SYM_TOKEN);
    send_symbol(SYM_IDLE);
    send_symbol(SYM_END);
    send_symbol(SYM_START);
    send_flit(make_header(0));
    send_flit(32'h0);
    send_symbol(SYM_ABORT);
    send_packet(1);
    checkpoint("symbols and bits after the trailer");

    // bits outside a packet count once and return tokens per flit
    for (int i = 0; i < 40; i++) send_bit(rnd() % 2 == 1);
    send_symbol(SYM_IDLE);
    for (int i = 0; i < 70; i++) send_bit(rnd() % 2 == 1);
    send_symbol(SYM_END);
    for (int i = 0; i < 32; i++) send_bit(rnd() % 2 == 1);
    send_packet(0);
    checkpoint("bits outside a packet");
  endtask

  task automatic test_buffer_full();
    // full at the header: no abort, every flit returns its credit
    send_full(1'b1);
    send_packet(2);
    send_full(1'b0);
    send_packet(0);
    checkpoint("buffer full at the header");

    // full at a payload flit and at the trailer: the open packet is aborted
    send_symbol(SYM_START);
    send_flit(make_header(3));
    send_flit(rnd());
    send_full(1'b1);
    send_flit(rnd());
    send_flit(rnd());
    send_flit(rnd());
    send_symbol(SYM_END);
    send_full(1'b0);
    send_symbol(SYM_START);
    send_flit(make_header(0));
    send_full(1'b1);
    send_flit(rnd());
    send_symbol(SYM_END);
    send_full(1'b0);
    send_packet(1);
    checkpoint("buffer full inside a packet");
  endtask

  task automatic run_directed(string rate);
    test_lock();
    test_symbols();
    test_packets();
    test_framing();
    test_buffer_full();
    $display("directed cases done at %s", rate);
  endtask

  // every single flipped half-bit of one packet
  task automatic run_flip_sweep();
    int halves;
    int base;
    int good_before;
    model_on = 1'b0;
    good_before = pc_good;
    base = line_q.size();
    send_packet(1, TRAILER_GOOD, 1, 10, SYM_TOKEN);
    halves = line_q.size() - base;
    wait_drain();
    for (int position = 0; position < halves; position++) begin
      send_symbol(SYM_IDLE);
      base = line_q.size();
      send_packet(1, TRAILER_GOOD, 1, 10, SYM_TOKEN);
      line_q.insert(base + position, ITEM_FLIP);
      for (int i = 0; i < 3; i++) send_symbol(SYM_IDLE);
      send_packet(0);
      wait_drain();
      if (pc_next != sent_count.size()) begin
        fail($sformatf("flip at half-bit %0d: the clean packet after it was not delivered", position
             ));
      end
    end
    $display("flip sweep over %0d half-bits done, %0d good packets", halves, pc_good - good_before);
    send_quiet(QUIET_HALVES);
    wait_drain();
    clear_results();
    model_reset();
    model_on = 1'b1;
    send_symbol(SYM_IDLE);
    send_symbol(SYM_IDLE);
    send_packet(2);
    checkpoint("recovery after the flip sweep");
  endtask

  // random packets with random flips
  task automatic run_noise(int packets);
    int good_before;
    int flips_before;
    model_on     = 1'b0;
    good_before  = pc_good;
    flips_before = flips;
    flip_ppm     = NOISE_PPM;
    for (int i = 0; i < packets; i++) begin
      if (rnd() % 4 == 0) send_packet(rnd_range(0, MAX_PAYLOAD));
      else begin
        send_packet(rnd_range(0, MAX_PAYLOAD), rnd() % 8 == 0 ? TRAILER_STOMP : TRAILER_GOOD,
                    rnd_range(0, 3), rnd_range(0, 31), rnd() % 2 == 0 ? SYM_TOKEN : sym_rack(
                    1'b1, 3'd2));
      end
      if (rnd() % 2 == 0) send_symbol(SYM_IDLE);
      while (line_q.size() > 2000) @(posedge clk);
    end
    wait_drain();
    flip_ppm = 0;
    $display("noise: %0d packets, %0d flipped half-bits, %0d delivered good", packets,
             flips - flips_before, pc_good - good_before);
    if (pc_good - good_before < packets / 8) fail("noise: too few packets delivered");
    send_quiet(QUIET_HALVES);
    wait_drain();
    clear_results();
    model_reset();
    model_on = 1'b1;
    send_symbol(SYM_IDLE);
    send_symbol(SYM_IDLE);
    send_packet(MAX_PAYLOAD);
    checkpoint("recovery after noise");
  endtask

  // every edge late by up to one sender cycle, on top of the rate offset
  task automatic run_jitter(real offset, string rate);
    restart_line(offset);
    jitter_ns = half_ns / CYCLES_PER_HALF;
    send_symbol(SYM_IDLE);
    send_symbol(SYM_IDLE);
    checkpoint("relock with jitter");
    test_symbols();
    test_packets();
    run_noise(NOISE_PACKETS);
    jitter_ns = 0.0;
    $display("jitter cases done at %s", rate);
  endtask

  // one-cycle resets at random points of a packet on the line, released at the
  // clock edge, each followed by a clean packet that must be delivered
  task automatic run_resets(int count);
    int good_before;
    model_on = 1'b0;
    good_before = pc_good;
    for (int i = 0; i < count; i++) begin
      send_symbol(SYM_IDLE);
      send_packet(rnd_range(0, MAX_PAYLOAD), TRAILER_GOOD, rnd_range(0, 3), rnd_range(0, 31),
                  SYM_TOKEN);
      repeat (rnd_range(1, line_q.size() * CYCLES_PER_HALF)) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
      #(CLK_NS / 4.0);
      if (locked || push || abort || bit_write || frame_error || token_return)
        fail($sformatf("reset %0d: receiver active in the first cycle after reset", i));
      for (int j = 0; j < 3; j++) send_symbol(SYM_IDLE);
      send_packet(rnd_range(0, MAX_PAYLOAD));
      wait_drain();
      if (pc_next != sent_count.size())
        fail($sformatf("reset %0d: the clean packet after it was not delivered", i));
    end
    $display("%0d one-cycle resets done, %0d good packets", count, pc_good - good_before);
    send_quiet(QUIET_HALVES);
    wait_drain();
    clear_results();
    model_reset();
    model_on = 1'b1;
    send_symbol(SYM_IDLE);
    send_symbol(SYM_IDLE);
    send_packet(2);
    checkpoint("recovery after the resets");
  endtask

  // watchdog
  int cycles;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog expired", test_name);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int seed;
    seed = 1;
    test_name = "tb_sbr_link_rx";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    rng_state = 32'h9e37_79b9 ^ seed;
    errors    = 0;
    checks    = 0;
    cycles    = 0;
    flips     = 0;
    flip_ppm  = 0;
    jitter_ns = 0.0;
    pc_open   = 1'b0;
    pc_next   = 0;
    pc_good   = 0;
    half_ns   = CYCLES_PER_HALF * CLK_NS;
    phase_ns  = CLK_NS * real'(rnd_range(1, 1000)) / 100.0;
    fill_idle = 1'b0;
    model_on  = 1'b1;
    m_full    = 1'b0;
    model_reset();
    clear_results();
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    fill_idle = 1'b1;
    send_symbol(SYM_IDLE);
    send_symbol(SYM_IDLE);
    checkpoint("first lock");

    if (test_name == "link_rx_reset") begin
      run_resets(64);
      if (errors == 0 && checks > 0) $display("PASS %s", test_name);
      else begin
        $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
        $fatal(1, "%s failed", test_name);
      end
      $finish;
    end

    run_directed("nominal rate");
    run_noise(NOISE_PACKETS);
    restart_line(-0.02);
    run_directed("-2% rate");
    run_flip_sweep();
    run_noise(NOISE_PACKETS);
    restart_line(0.02);
    run_directed("+2% rate");
    run_flip_sweep();
    run_noise(NOISE_PACKETS);

    run_jitter(-0.02, "-2% rate");
    run_jitter(0.02, "+2% rate");

    if (errors == 0 && checks > 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  end

endmodule
