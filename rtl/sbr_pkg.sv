package sbr_pkg;

  // flit stream
  localparam int unsigned FLIT_W = 32;

  typedef enum logic [1:0] {
    KIND_HEAD     = 2'd0,
    KIND_BODY     = 2'd1,
    KIND_END_GOOD = 2'd2,
    KIND_END_BAD  = 2'd3
  } flit_kind_e;

  typedef struct packed {
    logic [FLIT_W-1:0] data;
    flit_kind_e        kind;
  } flit_t;

  // END_BAD carries this data bit set when the trailer arrived (forward stomped),
  // and clear when the packet was cut short (forward with ABORT)
  localparam int unsigned END_TRAILER_SEEN_BIT = 0;

  // the bad end of a packet cut short, as the receive buffer writes it over a waiting entry
  localparam flit_t FLIT_CUT_END = '{data: '0, kind: KIND_END_BAD};

  // line timing in hub cycles
  localparam int unsigned CYCLES_PER_BIT = 8;
  localparam int unsigned CYCLES_PER_HALF = 4;
  localparam int unsigned FLIT_BITS = 32;
  localparam int unsigned SYMBOL_BITS = 8;
  localparam int unsigned SYNC_BITS = 2;
  localparam int unsigned CODE_BITS = 6;
  localparam int unsigned INFO_BITS = 5;
  localparam int unsigned LOCK_SYMBOLS = 2;
  localparam int unsigned DOWN_BIT_TIMES = 32;

  // credits, resync and stop
  localparam int unsigned BUF_DEPTH = 4;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned RESYNC_PACKETS = 16;
  localparam int unsigned RESYNC_TIMEOUT = 1024;
  localparam int unsigned XOFF_REPEAT = 256;
  localparam int unsigned XOFF_LEASE = 1024;

  // control symbol information values; the code word is {^info, info}, bit 0 first
  typedef logic [INFO_BITS-1:0] sym_info_t;

  localparam sym_info_t SYM_IDLE = 5'h01;
  localparam sym_info_t SYM_START = 5'h02;
  localparam sym_info_t SYM_END = 5'h03;
  localparam sym_info_t SYM_ABORT = 5'h04;
  localparam sym_info_t SYM_RESYNC0 = 5'h06;
  localparam sym_info_t SYM_RESYNC1 = 5'h07;
  localparam sym_info_t SYM_TOKEN = 5'h08;
  localparam sym_info_t SYM_RREQ = 5'h09;
  localparam sym_info_t SYM_XOFF = 5'h0a;
  localparam sym_info_t SYM_XON = 5'h0b;
  localparam sym_info_t SYM_RACK_BASE = 5'h10;  // {1, id, free[2:0]}, free 0 to 4

  localparam int unsigned RACK_ID_BIT = 3;
  localparam int unsigned RACK_FREE_W = 3;

  function automatic logic [CODE_BITS-1:0] sym_code(sym_info_t info);
    return {^info, info};
  endfunction

  function automatic sym_info_t sym_rack(logic id, logic [RACK_FREE_W-1:0] free);
    return {2'b10, free} | (sym_info_t'(id) << RACK_ID_BIT);
  endfunction

  // packet limits
  localparam int unsigned MAX_PAYLOAD = 8;
  localparam int unsigned MAX_PACKET_FLITS = MAX_PAYLOAD + 2;

  // header fields
  localparam int unsigned HOP_W = 4;
  localparam int unsigned OPCODE_W = 4;
  localparam int unsigned LEN_W = 4;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned ARG_W = 12;
  localparam int unsigned HUB_ID_W = 4;
  localparam int unsigned CODE_W = 4;

  typedef logic [SEQ_W-1:0] seq_t;

  typedef struct packed {
    logic [HOP_W-1:0]    hop;
    logic [OPCODE_W-1:0] opcode;
    logic [LEN_W-1:0]    length;
    seq_t                seq;
    logic [ARG_W-1:0]    arg;
  } cmd_hdr_t;

  typedef struct packed {
    logic [HUB_ID_W-1:0] hub_id;
    logic [CODE_W-1:0]   code;
    logic [LEN_W-1:0]    length;
    seq_t                seq;
    logic [ARG_W-1:0]    detail;
  } rsp_hdr_t;

  // trailer: crc in the low half, zero above
  localparam int unsigned CRC_W = 16;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hffff;

  // opcodes
  typedef enum logic [OPCODE_W-1:0] {
    OP_PING         = 4'd0,
    OP_REG_READ     = 4'd1,
    OP_REG_WRITE    = 4'd2,
    OP_SHIFT_LOAD   = 4'd3,
    OP_SHIFT_COMMIT = 4'd4,
    OP_SHIFT_READ   = 4'd5
  } opcode_e;

  // response codes
  typedef enum logic [CODE_W-1:0] {
    RSP_OK         = 4'd0,
    RSP_SEQ_ERR    = 4'd1,
    RSP_BUSY       = 4'd2,
    RSP_ABORTED    = 4'd3,
    RSP_NO_ROUTE   = 4'd4,
    RSP_BAD_OPCODE = 4'd5,
    RSP_BAD_LEN    = 4'd6,
    RSP_BAD_ADDR   = 4'd7,
    RSP_NOT_READY  = 4'd8,
    RSP_NO_POWER   = 4'd9,
    RSP_REFUSED    = 4'd10
  } rsp_code_e;

  // shift command arguments
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned CHUNKS_PER_BANK = 16;
  localparam int unsigned WORDS_PER_CHUNK = 8;
  localparam int unsigned BANK_WORDS = CHUNKS_PER_BANK * WORDS_PER_CHUNK;
  localparam int unsigned STAGING_WORDS = NUM_BANKS * BANK_WORDS;
  localparam int unsigned MAX_SHIFT_BITS = BANK_WORDS * FLIT_W;
  localparam int unsigned SHIFT_LEN_W = 13;

  // staging store: one ram per bank, the bank's chunks in words 0 to 127 and
  // its landing slot from word 128
  localparam int unsigned STAGE_RAM_WORDS = 256;
  localparam int unsigned STAGE_ADDR_W = 8;
  localparam int unsigned BANK_WORD_W = 7;
  localparam int unsigned CHUNK_WORD_W = 3;
  localparam logic [STAGE_ADDR_W-1:0] LANDING_BASE = 8'd128;

  localparam int unsigned ARG_CHUNK_LSB = 0;
  localparam int unsigned ARG_CHUNK_W = 4;
  localparam int unsigned ARG_BANK_BIT = 4;
  localparam int unsigned ARG_SEG_LSB = 0;
  localparam int unsigned ARG_SEG_W = 6;
  localparam int unsigned ARG_COMMIT_BANK_BIT = 6;
  localparam int unsigned ARG_CAPTURE_BIT = 7;

  // register file: word offsets (byte address / 4)
  localparam int unsigned REG_ADDR_W = 10;
  typedef logic [REG_ADDR_W-1:0] reg_addr_t;

  localparam reg_addr_t REG_ID = 10'h000;
  localparam reg_addr_t REG_PARAM = 10'h001;
  localparam reg_addr_t REG_LINK_CTRL = 10'h004;
  localparam reg_addr_t REG_LINK_STATUS = 10'h005;
  localparam reg_addr_t REG_UP_ERRORS = 10'h006;
  localparam reg_addr_t REG_DN_ERRORS = 10'h007;
  localparam reg_addr_t REG_SEQ_STATE = 10'h008;
  localparam reg_addr_t REG_IRQ_STATUS = 10'h00c;
  localparam reg_addr_t REG_IRQ_ENABLE = 10'h00d;
  localparam reg_addr_t REG_BOOT_CTRL = 10'h010;
  localparam reg_addr_t REG_SEQ_STATUS = 10'h011;
  localparam reg_addr_t REG_MARCH_LEN = 10'h012;
  localparam reg_addr_t REG_MARCH_ELEM0 = 10'h018;
  localparam reg_addr_t REG_LIVE0 = 10'h020;
  localparam reg_addr_t REG_RECORD0 = 10'h030;

  localparam logic [15:0] ID_MAGIC = 16'h5b15;
  localparam logic [7:0] ID_VERSION = 8'h01;

  // identity and parameter words, read in ID and PARAM and returned by PING
  function automatic logic [FLIT_W-1:0] id_word(logic [HUB_ID_W-1:0] hub_id);
    return {ID_MAGIC, ID_VERSION, 4'd0, hub_id};
  endfunction

  function automatic logic [FLIT_W-1:0] param_word(logic [4:0] num_mems, logic [4:0] addr_w,
                                                   logic [2:0] col_bits, logic [6:0] num_segs);
    return {1'b0, num_segs, 5'd0, col_bits, 3'd0, addr_w, 3'd0, num_mems};
  endfunction

  // link control and status bits
  localparam int unsigned LINK_CTRL_UP_STOP = 0;
  localparam int unsigned LINK_CTRL_DN_STOP = 1;
  localparam int unsigned LINK_CTRL_CLEAR = 8;

  typedef struct packed {
    logic [7:0] frame_errors;
    logic [7:0] stomped;
    logic [7:0] crc_errors;
  } link_counters_t;

  typedef struct packed {
    logic                rx_locked;
    logic                tx_up;
    logic [CREDIT_W-1:0] credits;
  } link_state_t;

  // interrupt sources
  localparam int unsigned IRQ_W = 5;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_UNREPAIRABLE = 1;
  localparam int unsigned IRQ_WATCHDOG = 2;
  localparam int unsigned IRQ_CHAIN = 3;
  localparam int unsigned IRQ_LINK = 4;

  // sizes
  localparam int unsigned MAX_MEMS = 16;
  localparam int unsigned MEM_INDEX_W = 4;
  localparam int unsigned MAX_SEGS = 64;
  localparam int unsigned ROW_FIELD_W = 16;

  // sequencer state and status bits, as read in SEQ_STATUS
  typedef enum logic [2:0] {
    SEQ_IDLE         = 3'd0,
    SEQ_CHAIN_CLEAR  = 3'd1,
    SEQ_FIRST_PASS   = 3'd2,
    SEQ_REPAIR_CHAIN = 3'd3,
    SEQ_RERUN        = 3'd4,
    SEQ_RELOAD       = 3'd5,
    SEQ_READY        = 3'd6,
    SEQ_STOPPING     = 3'd7
  } seq_state_e;

  localparam int unsigned SEQ_STATUS_W = 16;
  localparam int unsigned SEQ_STATUS_RUNNING = 4;
  localparam int unsigned SEQ_STATUS_READY = 5;
  localparam int unsigned SEQ_STATUS_CHAIN_FAIL = 6;
  localparam int unsigned SEQ_STATUS_WDOG = 7;
  localparam int unsigned SEQ_STATUS_FALLBACK = 8;

  // repair chain operations: every enable off, the allocated instances, or the record
  typedef enum logic [1:0] {
    CHAIN_CLEAR     = 2'd0,
    CHAIN_ALLOCATED = 2'd1,
    CHAIN_RECORD    = 2'd2
  } chain_mode_e;

  // repair allocator live state and record state
  typedef enum logic [2:0] {
    MEM_NOT_RUN      = 3'd0,
    MEM_PASS         = 3'd1,
    MEM_ALLOCATED    = 3'd2,
    MEM_REPAIRED     = 3'd3,
    MEM_UNREPAIRABLE = 3'd4
  } mem_state_e;

  // march program: one element is {order, last_op[1:0], op3..op0}, one op is {invert, write}
  localparam int unsigned MARCH_MAX_ELEMS = 8;
  localparam int unsigned MARCH_MAX_OPS = 4;
  localparam int unsigned MARCH_ELEM_W = 11;

  typedef struct packed {
    logic invert;
    logic write;
  } march_op_t;

  typedef struct packed {
    logic                          down;
    logic [1:0]                    last_op;
    march_op_t [MARCH_MAX_OPS-1:0] ops;
  } march_elem_t;

  localparam march_op_t OP_R0 = '{invert: 1'b0, write: 1'b0};
  localparam march_op_t OP_R1 = '{invert: 1'b1, write: 1'b0};
  localparam march_op_t OP_W0 = '{invert: 1'b0, write: 1'b1};
  localparam march_op_t OP_W1 = '{invert: 1'b1, write: 1'b1};
  localparam march_op_t OP_NONE = '{invert: 1'b0, write: 1'b0};

  // march c-: up(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) up(r0)
  localparam int unsigned MARCH_C_MINUS_LEN = 6;
  localparam march_elem_t [MARCH_MAX_ELEMS-1:0] MARCH_C_MINUS = '{
      '{down: 1'b0, last_op: 2'd0, ops: '{OP_NONE, OP_NONE, OP_NONE, OP_NONE}},
      '{down: 1'b0, last_op: 2'd0, ops: '{OP_NONE, OP_NONE, OP_NONE, OP_NONE}},
      '{down: 1'b0, last_op: 2'd0, ops: '{OP_NONE, OP_NONE, OP_NONE, OP_R0}},
      '{down: 1'b1, last_op: 2'd1, ops: '{OP_NONE, OP_NONE, OP_W0, OP_R1}},
      '{down: 1'b1, last_op: 2'd1, ops: '{OP_NONE, OP_NONE, OP_W1, OP_R0}},
      '{down: 1'b0, last_op: 2'd1, ops: '{OP_NONE, OP_NONE, OP_W0, OP_R1}},
      '{down: 1'b0, last_op: 2'd1, ops: '{OP_NONE, OP_NONE, OP_W1, OP_R0}},
      '{down: 1'b0, last_op: 2'd0, ops: '{OP_NONE, OP_NONE, OP_NONE, OP_W0}}
  };

  // backgrounds
  localparam logic [FLIT_W-1:0] BG_SOLID = 32'h0000_0000;
  localparam logic [FLIT_W-1:0] BG_CHECKER_EVEN = 32'h5555_5555;
  localparam logic [FLIT_W-1:0] BG_CHECKER_ODD = 32'haaaa_aaaa;

  // boot control fields
  localparam int unsigned BOOT_MODE_BIT = 0;
  localparam int unsigned BOOT_START_BIT = 1;
  localparam int unsigned BOOT_BG_SOLID_BIT = 4;
  localparam int unsigned BOOT_BG_CHECKER_BIT = 5;
  localparam int unsigned BOOT_WDOG_LSB = 8;
  localparam int unsigned BOOT_WDOG_W = 5;
  localparam logic [BOOT_WDOG_W-1:0] BOOT_WDOG_RESET = 5'd20;

  // power-off abort bound in cycles from the request at the synchronizer input
  localparam int unsigned ABORT_CYCLES = 64;

endpackage
