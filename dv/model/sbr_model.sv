package sbr_model_pkg;
  import sbr_pkg::*;

  localparam int unsigned MODEL_MAX_HUBS = 8;
  localparam int unsigned MODEL_MAX_MEMS = 16;
  localparam int unsigned MODEL_MAX_SEGS = 64;
  localparam int unsigned MODEL_ELEMS = 8;

  typedef logic [31:0] word_t;

  // register access outcome, as for a packet or for APB
  localparam int unsigned ACC_OK = 0;
  localparam int unsigned ACC_BAD_ADDR = 1;
  localparam int unsigned ACC_REFUSED = 2;

  // port index for link counters
  localparam int unsigned PORT_UP = 0;
  localparam int unsigned PORT_DN = 1;

  // interface constants, typed from the specification
  localparam logic [31:0] MODEL_ID_MAGIC = 32'h5b15_0000;
  localparam logic [31:0] MODEL_ID_VERSION = 32'h0000_0100;
  localparam logic [31:0] MODEL_BOOT_CTRL_RESET = 32'h0000_1410;
  localparam logic [31:0] MODEL_BOOT_CTRL_RW = 32'h0000_1f31;
  localparam logic [3:0] MODEL_MARCH_LEN_RESET = 4'd6;

  // march c- as {order, last op, op3..op0}, op = {invert, write}
  localparam logic [10:0] MODEL_MARCH_C[6] = '{
      11'h001,  // up w0
      11'h10c,  // up r0 w1
      11'h106,  // up r1 w0
      11'h50c,  // down r0 w1
      11'h506,  // down r1 w0
      11'h000  // up r0
  };

  // hub configuration
  int unsigned num_hubs = 0;
  logic [3:0] cfg_hub_id[MODEL_MAX_HUBS];
  int unsigned cfg_num_mems[MODEL_MAX_HUBS];
  int unsigned cfg_addr_w[MODEL_MAX_HUBS];
  int unsigned cfg_col_bits[MODEL_MAX_HUBS];
  int unsigned cfg_num_segs[MODEL_MAX_HUBS];
  int unsigned cfg_mem_words[MODEL_MAX_HUBS][MODEL_MAX_MEMS];

  // register state
  logic [1:0] reg_link_stop[MODEL_MAX_HUBS];
  logic [4:0] reg_irq_status[MODEL_MAX_HUBS];
  logic [4:0] reg_irq_enable[MODEL_MAX_HUBS];
  logic [31:0] reg_boot_ctrl[MODEL_MAX_HUBS];
  logic [3:0] reg_march_len[MODEL_MAX_HUBS];
  logic [10:0] reg_march_elem[MODEL_MAX_HUBS][MODEL_ELEMS];
  logic [2:0] reg_record_state[MODEL_MAX_HUBS][MODEL_MAX_MEMS];
  logic [15:0] reg_record_row[MODEL_MAX_HUBS][MODEL_MAX_MEMS];

  // hardware state seen in registers
  bit hw_seq_running[MODEL_MAX_HUBS];
  bit hw_pwr_good[MODEL_MAX_HUBS];
  bit hw_up_locked[MODEL_MAX_HUBS];
  bit hw_up_tx_up[MODEL_MAX_HUBS];
  bit hw_dn_locked[MODEL_MAX_HUBS];
  bit hw_dn_tx_up[MODEL_MAX_HUBS];
  int unsigned hw_counter[MODEL_MAX_HUBS][2][3];  // port, {crc, stomped, frame}
  bit hw_counters_known[MODEL_MAX_HUBS];

  // sequence state
  seq_t seq_expected[MODEL_MAX_HUBS];
  seq_t seq_last[MODEL_MAX_HUBS];
  bit seq_replay_valid[MODEL_MAX_HUBS];
  word_t seq_cached[MODEL_MAX_HUBS];
  int unsigned seq_executed[MODEL_MAX_HUBS];

  // staging banks
  word_t bank_data[MODEL_MAX_HUBS][NUM_BANKS][BANK_WORDS];
  bit bank_valid[MODEL_MAX_HUBS][NUM_BANKS][CHUNKS_PER_BANK];
  bit bank_captured[MODEL_MAX_HUBS][NUM_BANKS];
  bit bank_aborted[MODEL_MAX_HUBS][NUM_BANKS];
  bit commit_busy[MODEL_MAX_HUBS];
  int unsigned commit_bank[MODEL_MAX_HUBS];
  int unsigned commit_segment[MODEL_MAX_HUBS];
  int unsigned commit_length[MODEL_MAX_HUBS];
  bit commit_capture[MODEL_MAX_HUBS];

  // memory side as sbr_mem_model_pkg predicts it; a clear mask bit is not predicted
  logic [2:0] live_state[MODEL_MAX_HUBS][MODEL_MAX_MEMS];
  logic live_timeout[MODEL_MAX_HUBS][MODEL_MAX_MEMS];
  logic [15:0] live_row[MODEL_MAX_HUBS][MODEL_MAX_MEMS];
  logic [31:0] live_mask[MODEL_MAX_HUBS][MODEL_MAX_MEMS];
  logic [31:0] record_mask[MODEL_MAX_HUBS][MODEL_MAX_MEMS];
  logic [15:0] seq_status[MODEL_MAX_HUBS];
  logic [15:0] seq_status_mask[MODEL_MAX_HUBS];
  logic [IRQ_W-1:0] irq_unknown[MODEL_MAX_HUBS];

  // segments; they keep their state through a reset of their hub
  typedef logic [MAX_SHIFT_BITS-1:0] seg_bits_t;
  int unsigned seg_length[MODEL_MAX_HUBS][MODEL_MAX_SEGS];
  seg_bits_t seg_capture_value[MODEL_MAX_HUBS][MODEL_MAX_SEGS];
  seg_bits_t seg_shift_reg[MODEL_MAX_HUBS][MODEL_MAX_SEGS];
  seg_bits_t seg_update_reg[MODEL_MAX_HUBS][MODEL_MAX_SEGS];
  int unsigned seg_updates[MODEL_MAX_HUBS][MODEL_MAX_SEGS];
  bit seg_busy[MODEL_MAX_HUBS][MODEL_MAX_SEGS];

  // helpers for packets
  function automatic word_t cmd_header(int unsigned hop, int unsigned opcode, int unsigned length,
                                       int unsigned seq, int unsigned arg);
    return {hop[3:0], opcode[3:0], length[3:0], seq[7:0], arg[11:0]};
  endfunction

  function automatic word_t rsp_header(logic [3:0] hub_id, int unsigned code, int unsigned length,
                                       int unsigned seq, int unsigned detail);
    return {hub_id, code[3:0], length[3:0], seq[7:0], detail[11:0]};
  endfunction

  function automatic int unsigned hdr_hop(word_t header);
    return header[31:28];
  endfunction

  function automatic int unsigned hdr_opcode(word_t header);
    return header[27:24];
  endfunction

  function automatic int unsigned hdr_length(word_t header);
    return header[23:20];
  endfunction

  function automatic int unsigned hdr_seq(word_t header);
    return header[19:12];
  endfunction

  function automatic int unsigned hdr_arg(word_t header);
    return header[11:0];
  endfunction

  function automatic int unsigned expected_length(int unsigned opcode);
    case (opcode)
      OP_PING: return 0;
      OP_REG_READ: return 0;
      OP_REG_WRITE: return 1;
      OP_SHIFT_LOAD: return 8;
      OP_SHIFT_COMMIT: return 1;
      OP_SHIFT_READ: return 0;
      default: return 0;
    endcase
  endfunction

  function automatic bit is_state_changing(int unsigned opcode);
    return opcode == OP_REG_WRITE || opcode == OP_SHIFT_COMMIT;
  endfunction

  function automatic bit is_defined_opcode(int unsigned opcode);
    return opcode <= OP_SHIFT_READ;
  endfunction

  // configuration
  function automatic void model_init(int unsigned hubs);
    num_hubs = hubs;
    for (int h = 0; h < MODEL_MAX_HUBS; h++) begin
      hw_pwr_good[h] = 1'b1;
      hw_seq_running[h] = 1'b0;
      hw_up_locked[h] = 1'b0;
      hw_up_tx_up[h] = 1'b0;
      hw_dn_locked[h] = 1'b0;
      hw_dn_tx_up[h] = 1'b0;
      for (int s = 0; s < MODEL_MAX_SEGS; s++) seg_busy[h][s] = 1'b0;
    end
  endfunction

  function automatic void model_config(int unsigned hub, logic [3:0] hub_id, int unsigned num_mems,
                                       int unsigned addr_w, int unsigned col_bits,
                                       int unsigned num_segs);
    cfg_hub_id[hub]   = hub_id;
    cfg_num_mems[hub] = num_mems;
    cfg_addr_w[hub]   = addr_w;
    cfg_col_bits[hub] = col_bits;
    cfg_num_segs[hub] = num_segs;
    for (int m = 0; m < MODEL_MAX_MEMS; m++) cfg_mem_words[hub][m] = 1 << addr_w;
  endfunction

  function automatic void model_set_mem_words(int unsigned hub, int unsigned mem,
                                              int unsigned words);
    cfg_mem_words[hub][mem] = words;
  endfunction

  function automatic int unsigned row_w(int unsigned hub);
    return cfg_addr_w[hub] - cfg_col_bits[hub];
  endfunction

  // reset of one hub alone
  function automatic void model_reset(int unsigned hub);
    reg_link_stop[hub]  = '0;
    reg_irq_status[hub] = '0;
    reg_irq_enable[hub] = '0;
    reg_boot_ctrl[hub]  = MODEL_BOOT_CTRL_RESET;
    reg_march_len[hub]  = MODEL_MARCH_LEN_RESET;
    for (int e = 0; e < MODEL_ELEMS; e++) begin
      reg_march_elem[hub][e] = (e < 6) ? MODEL_MARCH_C[e] : 11'h000;
    end
    for (int m = 0; m < MODEL_MAX_MEMS; m++) begin
      reg_record_state[hub][m] = '0;
      reg_record_row[hub][m]   = '0;
      live_state[hub][m] = '0;
      live_timeout[hub][m] = 1'b0;
      live_row[hub][m] = '0;
      live_mask[hub][m] = '1;
      record_mask[hub][m] = '1;
    end
    seq_status[hub] = '0;
    seq_status_mask[hub] = '1;
    irq_unknown[hub] = '0;
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < 3; c++) hw_counter[hub][p][c] = 0;
    end
    hw_counters_known[hub] = 1'b1;
    hw_seq_running[hub] = 1'b0;
    seq_expected[hub] = '0;
    seq_last[hub] = '0;
    seq_replay_valid[hub] = 1'b0;
    seq_cached[hub] = '0;
    seq_executed[hub] = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_captured[hub][b] = 1'b0;
      bank_aborted[hub][b]  = 1'b0;
      for (int c = 0; c < CHUNKS_PER_BANK; c++) bank_valid[hub][b][c] = 1'b0;
    end
    commit_busy[hub] = 1'b0;
  endfunction

  // link state as the testbench sees it; a link at rest has all four credits
  function automatic void model_set_links(int unsigned hub, bit up_locked, bit up_tx_up,
                                          bit dn_locked, bit dn_tx_up);
    hw_up_locked[hub] = up_locked;
    hw_up_tx_up[hub]  = up_tx_up;
    hw_dn_locked[hub] = dn_locked;
    hw_dn_tx_up[hub]  = dn_tx_up;
  endfunction

  function automatic void model_set_up_link(int unsigned hub, bit locked, bit tx_up);
    hw_up_locked[hub] = locked;
    hw_up_tx_up[hub]  = tx_up;
  endfunction

  function automatic void model_set_dn_link(int unsigned hub, bit locked, bit tx_up);
    hw_dn_locked[hub] = locked;
    hw_dn_tx_up[hub]  = tx_up;
  endfunction

  function automatic void model_set_pwr_good(int unsigned hub, bit value);
    hw_pwr_good[hub] = value;
  endfunction

  // i_seg_busy of one segment as the test expects it when the hub decides the next commit
  function automatic void model_set_seg_busy(int unsigned hub, int unsigned seg, bit value);
    seg_busy[hub][seg] = value;
  endfunction

  function automatic void model_set_running(int unsigned hub, bit value);
    hw_seq_running[hub] = value;
  endfunction

  // counter increments the testbench caused; unknown after noise
  function automatic void model_count(int unsigned hub, int unsigned port, int unsigned which);
    if (hw_counter[hub][port][which] < 255) hw_counter[hub][port][which]++;
    reg_irq_status[hub][IRQ_LINK] = 1'b1;
    irq_unknown[hub][IRQ_LINK] = 1'b0;
  endfunction

  // the open simulator assigns the x a value of its own, so the bit is also marked unknown
  function automatic void model_counters_unknown(int unsigned hub);
    hw_counters_known[hub] = 1'b0;
    reg_irq_status[hub][IRQ_LINK] = 1'bx;
    irq_unknown[hub][IRQ_LINK] = 1'b1;
  endfunction

  function automatic logic [31:0] id_value(int unsigned hub);
    return MODEL_ID_MAGIC | MODEL_ID_VERSION | 32'(cfg_hub_id[hub]);
  endfunction

  function automatic logic [31:0] param_value(int unsigned hub);
    logic [31:0] value = '0;
    value[4:0]   = 5'(cfg_num_mems[hub]);
    value[12:8]  = 5'(cfg_addr_w[hub]);
    value[18:16] = 3'(cfg_col_bits[hub]);
    value[30:24] = 7'(cfg_num_segs[hub]);
    return value;
  endfunction

  function automatic logic [12:0] port_status(bit locked, bit tx_up);
    logic [4:0] value;
    value[0]   = locked;
    value[1]   = tx_up;
    value[4:2] = tx_up ? 3'd4 : 3'd0;
    return 13'(value);
  endfunction

  function automatic logic [31:0] counters_value(int unsigned hub, int unsigned port);
    return {
      8'h00,
      8'(hw_counter[hub][port][2]),
      8'(hw_counter[hub][port][1]),
      8'(hw_counter[hub][port][0])
    };
  endfunction

  // register read: data and a mask of the bits the model can predict
  function automatic int unsigned model_reg_read(
      int unsigned hub, int unsigned addr, output logic [31:0] data, output logic [31:0] mask);
    int unsigned index;
    data = '0;
    mask = '1;
    if (addr >= 1024) return ACC_BAD_ADDR;
    case (addr)
      REG_ID: data = id_value(hub);
      REG_PARAM: data = param_value(hub);
      REG_LINK_CTRL: data = 32'(reg_link_stop[hub]);
      REG_LINK_STATUS: begin
        data = 32'(port_status(hw_up_locked[hub], hw_up_tx_up[hub])) |
            (32'(port_status(hw_dn_locked[hub], hw_dn_tx_up[hub])) << 8);
      end
      REG_UP_ERRORS: begin
        data = counters_value(hub, PORT_UP);
        if (!hw_counters_known[hub]) mask = 32'hff00_0000;
      end
      REG_DN_ERRORS: begin
        data = counters_value(hub, PORT_DN);
        if (!hw_counters_known[hub]) mask = 32'hff00_0000;
      end
      REG_SEQ_STATE: data = {23'd0, seq_replay_valid[hub], seq_expected[hub]};
      REG_IRQ_STATUS: begin
        for (int b = 0; b < IRQ_W; b++) begin
          data[b] = (reg_irq_status[hub][b] === 1'b1);
          mask[b] = (reg_irq_status[hub][b] !== 1'bx) && !irq_unknown[hub][b];
        end
      end
      REG_IRQ_ENABLE: data = 32'(reg_irq_enable[hub]);
      REG_BOOT_CTRL: data = reg_boot_ctrl[hub];
      REG_SEQ_STATUS: begin
        data = 32'(seq_status[hub]);
        mask = {16'hffff, seq_status_mask[hub]};
      end
      REG_MARCH_LEN: data = 32'(reg_march_len[hub]);
      default: begin
        if (addr >= REG_MARCH_ELEM0 && addr < REG_MARCH_ELEM0 + MODEL_ELEMS) begin
          index = addr - REG_MARCH_ELEM0;
          data  = 32'(reg_march_elem[hub][index]);
        end else if (addr >= REG_LIVE0 && addr < REG_LIVE0 + cfg_num_mems[hub]) begin
          index = addr - REG_LIVE0;
          data = {
            live_row[hub][index], 11'd0, live_timeout[hub][index], 1'b0, live_state[hub][index]
          };
          mask = live_mask[hub][index];
        end else if (addr >= REG_RECORD0 && addr < REG_RECORD0 + cfg_num_mems[hub]) begin
          index = addr - REG_RECORD0;
          data  = {reg_record_row[hub][index], 13'd0, reg_record_state[hub][index]};
          mask  = record_mask[hub][index];
        end else begin
          return ACC_BAD_ADDR;
        end
      end
    endcase
    for (int b = 0; b < 32; b++) begin
      if (data[b] === 1'bx) begin
        data[b] = 1'b0;
        mask[b] = 1'b0;
      end
    end
    return ACC_OK;
  endfunction

  // register write: outcome and state update
  function automatic int unsigned model_reg_write(int unsigned hub, int unsigned addr,
                                                  logic [31:0] data);
    int unsigned index;
    logic [15:0] row_mask;
    if (addr >= 1024) return ACC_BAD_ADDR;
    case (addr)
      REG_LINK_CTRL: begin
        reg_link_stop[hub] = data[1:0];
        if (data[LINK_CTRL_CLEAR]) begin
          for (int p = 0; p < 2; p++) begin
            for (int c = 0; c < 3; c++) hw_counter[hub][p][c] = 0;
          end
          hw_counters_known[hub] = 1'b1;
        end
        return ACC_OK;
      end
      REG_IRQ_STATUS: begin
        for (int b = 0; b < IRQ_W; b++) begin
          if (data[b] && reg_irq_status[hub][b] !== 1'bx) reg_irq_status[hub][b] = 1'b0;
          if (data[b]) irq_unknown[hub][b] = 1'b0;
        end
        return ACC_OK;
      end
      REG_IRQ_ENABLE: begin
        reg_irq_enable[hub] = data[4:0];
        return ACC_OK;
      end
      REG_BOOT_CTRL: begin
        if (hw_seq_running[hub]) return ACC_REFUSED;
        reg_boot_ctrl[hub] = data & MODEL_BOOT_CTRL_RW & ~(32'd1 << BOOT_START_BIT);
        return ACC_OK;
      end
      REG_MARCH_LEN: begin
        if (hw_seq_running[hub]) return ACC_REFUSED;
        reg_march_len[hub] = data[3:0];
        return ACC_OK;
      end
      REG_ID, REG_PARAM, REG_LINK_STATUS, REG_UP_ERRORS, REG_DN_ERRORS, REG_SEQ_STATE,
          REG_SEQ_STATUS:
      return ACC_BAD_ADDR;
      default: begin
        if (addr >= REG_MARCH_ELEM0 && addr < REG_MARCH_ELEM0 + MODEL_ELEMS) begin
          if (hw_seq_running[hub]) return ACC_REFUSED;
          reg_march_elem[hub][addr-REG_MARCH_ELEM0] = data[10:0];
          return ACC_OK;
        end
        if (addr >= REG_RECORD0 && addr < REG_RECORD0 + cfg_num_mems[hub]) begin
          if (hw_seq_running[hub]) return ACC_REFUSED;
          index = addr - REG_RECORD0;
          row_mask = 16'((32'd1 << row_w(hub)) - 1);
          reg_record_state[hub][index] = data[2:0];
          reg_record_row[hub][index] = data[31:16] & row_mask;
          record_mask[hub][index] = '1;
          return ACC_OK;
        end
        // live registers are read-only, everything else is unmapped
        return ACC_BAD_ADDR;
      end
    endcase
  endfunction

  // apb: the byte address with bits 1:0 ignored
  function automatic bit model_apb_read(int unsigned hub, logic [11:0] paddr,
                                        output logic [31:0] data, output logic [31:0] mask);
    int unsigned outcome = model_reg_read(hub, paddr[11:2], data, mask);
    if (outcome != ACC_OK) begin
      data = '0;
      mask = '1;
    end
    return outcome != ACC_OK;
  endfunction

  function automatic bit model_apb_write(int unsigned hub, logic [11:0] paddr, logic [31:0] data);
    return model_reg_write(hub, paddr[11:2], data) != ACC_OK;
  endfunction

  function automatic int unsigned access_code(int unsigned outcome);
    case (outcome)
      ACC_OK: return RSP_OK;
      ACC_REFUSED: return RSP_REFUSED;
      default: return RSP_BAD_ADDR;
    endcase
  endfunction

  // routing: the hub that consumes a packet sent with this hop count to hub 0
  function automatic void model_route(int unsigned hop, output int unsigned hub,
                                      output bit no_route, output int unsigned hop_in);
    hub = 0;
    hop_in = hop;
    no_route = 1'b0;
    while (hop_in != 0) begin
      if (!hw_dn_tx_up[hub] || hub + 1 >= num_hubs) begin
        no_route = 1'b1;
        return;
      end
      hub++;
      hop_in--;
    end
  endfunction

  // commit engine end; captured holds the bits read back from the segment
  function automatic void model_commit_done(int unsigned hub, bit captured[$]);
    int unsigned bank = commit_bank[hub];
    int unsigned length = commit_length[hub];
    for (int k = 0; k < length; k++) begin
      bank_data[hub][bank][k/32][k%32] = (k < captured.size()) ? captured[k] : 1'b0;
    end
    for (int c = 0; c <= (length - 1) / 256; c++) bank_valid[hub][bank][c] = 1'b1;
    bank_captured[hub][bank] = 1'b1;
    commit_busy[hub] = 1'b0;
  endfunction

  function automatic void model_commit_aborted(int unsigned hub);
    bank_aborted[hub][commit_bank[hub]] = 1'b1;
    commit_busy[hub] = 1'b0;
  endfunction

  function automatic void model_seg_config(int unsigned hub, int unsigned seg, int unsigned length,
                                           seg_bits_t capture_value);
    seg_length[hub][seg] = length;
    seg_capture_value[hub][seg] = capture_value;
    seg_shift_reg[hub][seg] = '0;
    seg_update_reg[hub][seg] = '0;
    seg_updates[hub][seg] = 0;
  endfunction

  // after a stop the number of shifts is not specified, so the testbench copies the segment
  function automatic void model_seg_set_shift_reg(int unsigned hub, int unsigned seg,
                                                  seg_bits_t value);
    seg_shift_reg[hub][seg] = value & ((seg_bits_t'(1) << seg_length[hub][seg]) - 1);
  endfunction

  // one segment through a commit: capture, shift of the bank bits, update
  function automatic void model_seg_commit(int unsigned hub, int unsigned seg, int unsigned bank,
                                           int unsigned length, bit capture,
                                           output bit scan_out[$]);
    int unsigned seg_len = seg_length[hub][seg];
    seg_bits_t shift_reg = capture ? seg_capture_value[hub][seg] : seg_shift_reg[hub][seg];
    scan_out = {};
    shift_reg &= (seg_bits_t'(1) << seg_len) - 1;
    for (int k = 0; k < length; k++) begin
      scan_out.push_back(shift_reg[0]);
      shift_reg = (shift_reg >> 1) |
          (seg_bits_t'(bank_data[hub][bank][k/32][k%32]) << (seg_len - 1));
    end
    seg_shift_reg[hub][seg]  = shift_reg;
    seg_update_reg[hub][seg] = shift_reg;
    seg_updates[hub][seg]++;
  endfunction

  // a commit that ended with its update pulse
  function automatic void model_commit_complete(int unsigned hub);
    bit scan_out[$];
    model_seg_commit(hub, commit_segment[hub], commit_bank[hub], commit_length[hub],
                     commit_capture[hub], scan_out);
    model_commit_done(hub, scan_out);
  endfunction

  function automatic logic model_bank_bit(int unsigned hub, int unsigned bank, int unsigned k);
    return bank_data[hub][bank][k/32][k%32];
  endfunction

  // a command's own effect, after the sequence rule
  function automatic void execute(int unsigned hub, word_t cmd[$], output int unsigned code,
                                  output word_t payload[$]);
    word_t header = cmd[0];
    int unsigned opcode = hdr_opcode(header);
    int unsigned arg = hdr_arg(header);
    int unsigned bank;
    int unsigned chunk;
    int unsigned segment;
    int unsigned length;
    int unsigned outcome;
    logic [31:0] data;
    logic [31:0] mask;
    bit ready;
    payload = {};
    code = RSP_OK;
    case (opcode)
      OP_PING: begin
        payload.push_back(id_value(hub));
        payload.push_back(param_value(hub));
      end
      OP_REG_READ: begin
        if (arg[11:10] != 0) begin
          code = RSP_BAD_ADDR;
        end else begin
          outcome = model_reg_read(hub, arg[9:0], data, mask);
          code = access_code(outcome);
          if (outcome == ACC_OK) payload.push_back(data);
        end
      end
      OP_REG_WRITE: begin
        if (arg[11:10] != 0) code = RSP_BAD_ADDR;
        else code = access_code(model_reg_write(hub, arg[9:0], cmd[1]));
      end
      OP_SHIFT_LOAD: begin
        bank  = arg[ARG_BANK_BIT];
        chunk = arg[ARG_CHUNK_W-1:0];
        if (commit_busy[hub] && commit_bank[hub] == bank) begin
          code = RSP_BUSY;
        end else begin
          if (bank_captured[hub][bank]) begin
            for (int c = 0; c < CHUNKS_PER_BANK; c++) bank_valid[hub][bank][c] = 1'b0;
            bank_captured[hub][bank] = 1'b0;
          end
          for (int w = 0; w < WORDS_PER_CHUNK; w++) begin
            bank_data[hub][bank][chunk*WORDS_PER_CHUNK+w] = cmd[1+w];
          end
          bank_valid[hub][bank][chunk] = 1'b1;
          bank_aborted[hub][bank] = 1'b0;
        end
      end
      OP_SHIFT_COMMIT: begin
        bank = arg[ARG_COMMIT_BANK_BIT];
        segment = arg[ARG_SEG_W-1:0];
        length = cmd[1][12:0];
        if (segment >= cfg_num_segs[hub]) begin
          code = RSP_BAD_ADDR;
        end else if (length == 0 || length > MAX_SHIFT_BITS) begin
          code = RSP_BAD_LEN;
        end else if (!hw_pwr_good[hub]) begin
          code = RSP_NO_POWER;
        end else begin
          ready = !bank_captured[hub][bank];
          for (int c = 0; c <= (length - 1) / 256; c++) begin
            if (!bank_valid[hub][bank][c]) ready = 1'b0;
          end
          if (!ready) begin
            code = RSP_NOT_READY;
          end else begin
            for (int c = 0; c < CHUNKS_PER_BANK; c++) bank_valid[hub][bank][c] = 1'b0;
            commit_busy[hub] = 1'b1;
            commit_bank[hub] = bank;
            commit_segment[hub] = segment;
            commit_length[hub] = length;
            commit_capture[hub] = arg[ARG_CAPTURE_BIT];
          end
        end
      end
      OP_SHIFT_READ: begin
        bank  = arg[ARG_BANK_BIT];
        chunk = arg[ARG_CHUNK_W-1:0];
        if (commit_busy[hub] && commit_bank[hub] == bank) code = RSP_BUSY;
        else if (bank_aborted[hub][bank]) code = RSP_ABORTED;
        else if (!bank_captured[hub][bank] || !bank_valid[hub][bank][chunk]) code = RSP_NOT_READY;
        else begin
          for (int w = 0; w < WORDS_PER_CHUNK; w++) begin
            payload.push_back(bank_data[hub][bank][chunk*WORDS_PER_CHUNK+w]);
          end
        end
      end
      default: code = RSP_BAD_OPCODE;
    endcase
  endfunction

  // the response to a good command packet sent to hub 0, and the state change it makes;
  // commit 0 predicts without changing any state
  function automatic void model_command(word_t cmd[$], bit commit, output int unsigned hub,
                                        output word_t rsp[$]);
    int unsigned hop_in;
    bit no_route;
    rsp = {};
    model_route(hdr_hop(cmd[0]), hub, no_route, hop_in);
    if (no_route) begin
      rsp.push_back(rsp_header(cfg_hub_id[hub], RSP_NO_ROUTE, 0, hdr_seq(cmd[0]), hop_in));
      return;
    end
    model_command_at(hub, cmd, commit, rsp);
  endfunction

  // the same for the hub that consumes the packet, whatever the links
  function automatic void model_command_at(int unsigned hub, word_t cmd[$], bit commit,
                                           output word_t rsp[$]);
    word_t header = cmd[0];
    int unsigned opcode = hdr_opcode(header);
    int unsigned length = hdr_length(header);
    int unsigned seq = hdr_seq(header);
    int unsigned code;
    word_t payload[$];
    rsp = {};
    if (!is_defined_opcode(opcode)) begin
      rsp.push_back(rsp_header(cfg_hub_id[hub], RSP_BAD_OPCODE, 0, seq, 0));
      return;
    end
    if (length != expected_length(opcode)) begin
      rsp.push_back(rsp_header(cfg_hub_id[hub], RSP_BAD_LEN, 0, seq, 0));
      return;
    end

    if (is_state_changing(opcode)) begin
      if (seq_t'(seq) == seq_expected[hub]) begin
        if (opcode == OP_SHIFT_COMMIT && (commit_busy[hub] || commit_seg_busy(hub, cmd))) begin
          rsp.push_back(rsp_header(cfg_hub_id[hub], RSP_BUSY, 0, seq, 0));
          return;
        end
        if (commit) begin
          execute(hub, cmd, code, payload);
          seq_last[hub] = seq_expected[hub];
          seq_expected[hub] = next_seq(seq_expected[hub]);
          seq_replay_valid[hub] = 1'b1;
          seq_executed[hub]++;
          seq_cached[hub] = rsp_header(cfg_hub_id[hub], code, 0, seq, 0);
          rsp.push_back(seq_cached[hub]);
        end else begin
          rsp.push_back(rsp_header(cfg_hub_id[hub], predict_code(hub, cmd), 0, seq, 0));
        end
      end else if (seq_replay_valid[hub] && seq_t'(seq) == seq_last[hub]) begin
        rsp.push_back(seq_cached[hub]);
      end else begin
        rsp.push_back(rsp_header(cfg_hub_id[hub], RSP_SEQ_ERR, 0, seq, seq_expected[hub]));
      end
      return;
    end

    // idempotent commands do not change register state, except shift loads
    if (commit || opcode != OP_SHIFT_LOAD) execute(hub, cmd, code, payload);
    else code = predict_code(hub, cmd);
    rsp.push_back(rsp_header(cfg_hub_id[hub], code, payload.size(), seq, 0));
    foreach (payload[i]) rsp.push_back(payload[i]);
  endfunction

  // a busy segment refuses the commit after the range check of the segment
  function automatic bit commit_seg_busy(int unsigned hub, word_t cmd[$]);
    int unsigned arg = hdr_arg(cmd[0]);
    int unsigned segment = arg[ARG_SEG_W-1:0];
    return segment < cfg_num_segs[hub] && seg_busy[hub][segment];
  endfunction

  // outcome of a state-changing command or a load without applying it
  function automatic int unsigned predict_code(int unsigned hub, word_t cmd[$]);
    int unsigned opcode = hdr_opcode(cmd[0]);
    int unsigned arg = hdr_arg(cmd[0]);
    int unsigned bank;
    int unsigned segment;
    int unsigned length;
    bit ready;
    case (opcode)
      OP_REG_WRITE: begin
        if (arg[11:10] != 0) return RSP_BAD_ADDR;
        return access_code(peek_write(hub, arg[9:0]));
      end
      OP_SHIFT_LOAD: begin
        bank = arg[ARG_BANK_BIT];
        if (commit_busy[hub] && commit_bank[hub] == bank) return RSP_BUSY;
        return RSP_OK;
      end
      OP_SHIFT_COMMIT: begin
        bank = arg[ARG_COMMIT_BANK_BIT];
        segment = arg[ARG_SEG_W-1:0];
        length = cmd[1][12:0];
        if (segment >= cfg_num_segs[hub]) return RSP_BAD_ADDR;
        if (length == 0 || length > MAX_SHIFT_BITS) return RSP_BAD_LEN;
        if (!hw_pwr_good[hub]) return RSP_NO_POWER;
        ready = !bank_captured[hub][bank];
        for (int c = 0; c <= (length - 1) / 256; c++) begin
          if (!bank_valid[hub][bank][c]) ready = 1'b0;
        end
        return ready ? RSP_OK : RSP_NOT_READY;
      end
      default: return RSP_OK;
    endcase
  endfunction

  // outcome of a register write without applying it
  function automatic int unsigned peek_write(int unsigned hub, int unsigned addr);
    case (addr)
      REG_LINK_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE: return ACC_OK;
      REG_BOOT_CTRL, REG_MARCH_LEN: return hw_seq_running[hub] ? ACC_REFUSED : ACC_OK;
      default: begin
        if ((addr >= REG_MARCH_ELEM0 && addr < REG_MARCH_ELEM0 + MODEL_ELEMS) ||
            (addr >= REG_RECORD0 && addr < REG_RECORD0 + cfg_num_mems[hub])) begin
          return hw_seq_running[hub] ? ACC_REFUSED : ACC_OK;
        end
        return ACC_BAD_ADDR;
      end
    endcase
  endfunction

  // the cached answer of an executed state-changing command, as long as it is the last one
  function automatic word_t seq_cached_for(word_t cmd[$]);
    int unsigned hub;
    int unsigned hop_in;
    bit no_route;
    model_route(hdr_hop(cmd[0]), hub, no_route, hop_in);
    return seq_cached[hub];
  endfunction

  // 0 follows only a reset, so 255 is followed by 1
  function automatic seq_t next_seq(seq_t value);
    return (value == 8'd255) ? 8'd1 : value + 8'd1;
  endfunction

  function automatic seq_t model_seq_last(int unsigned hub);
    return seq_last[hub];
  endfunction

  function automatic seq_t model_seq_expected(int unsigned hub);
    return seq_expected[hub];
  endfunction

  function automatic bit model_replay_valid(int unsigned hub);
    return seq_replay_valid[hub];
  endfunction

  function automatic string code_name(int unsigned code);
    case (code)
      RSP_OK: return "OK";
      RSP_SEQ_ERR: return "SEQ_ERR";
      RSP_BUSY: return "BUSY";
      RSP_ABORTED: return "ABORTED";
      RSP_NO_ROUTE: return "NO_ROUTE";
      RSP_BAD_OPCODE: return "BAD_OPCODE";
      RSP_BAD_LEN: return "BAD_LEN";
      RSP_BAD_ADDR: return "BAD_ADDR";
      RSP_NOT_READY: return "NOT_READY";
      RSP_NO_POWER: return "NO_POWER";
      RSP_REFUSED: return "REFUSED";
      default: return $sformatf("code%0d", code);
    endcase
  endfunction

endpackage
