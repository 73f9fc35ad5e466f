`timescale 1ns / 1ps

// one instance behind the test bus wrapper, with its spare row and repair register
module sbr_sram #(
    parameter int unsigned HUB = 0,
    parameter int unsigned MEM = 0,
    parameter int unsigned WORDS = 2048,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned COL_BITS = 2
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_sel,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [      31:0] i_wdata,
    output logic [      31:0] o_rdata,
    input  logic              i_rep_shift,
    input  logic              i_rep_update,
    input  logic              i_rep_sdi,
    output logic              o_rep_sdo
);
  import sbr_pkg::*;
  import sbr_model_pkg::*;
  import sbr_mem_model_pkg::*;

  localparam int unsigned ROW_W = ADDR_W - COL_BITS;
  localparam int unsigned COLS = 1 << COL_BITS;

  // words 0 to WORDS-1, then the spare row
  logic [31:0] cells[WORDS+COLS];
  logic [ROW_W:0] shift_reg;

  assign o_rep_sdo = shift_reg[0];

  initial begin
    for (int w = 0; w < WORDS + COLS; w++) begin
      cells[w] = $urandom;
      cell_mirror[HUB][MEM][w] = cells[w];
    end
    o_rdata = $urandom;
    shift_reg = '0;
    latch_en[HUB][MEM] = 1'b0;
    latch_row[HUB][MEM] = '0;
    if ($test$plusargs("mem_latch_random")) begin
      shift_reg = ($urandom << 16) ^ $urandom;
      mem_set_latch(HUB, MEM, $urandom_range(1), $urandom_range(WORDS / COLS - 1));
    end
  end

  // position in the march that this instance must see next
  localparam int unsigned POS_IDLE = 0;
  localparam int unsigned POS_RUN = 1;
  localparam int unsigned POS_DONE = 2;
  localparam int unsigned POS_LOST = 3;

  int unsigned pos_state = POS_IDLE;
  int unsigned pos_bg;
  int unsigned pos_elem;
  int unsigned pos_addr;
  int unsigned pos_op;
  logic [10:0] prog_elems[$];
  word_t prog_backgrounds[$];

  function automatic int unsigned physical(int unsigned addr);
    if (latch_en[HUB][MEM] === 1'b1 && (addr >> COL_BITS) == latch_row[HUB][MEM])
      return WORDS + (addr % COLS);
    return addr;
  endfunction

  function automatic void store(int unsigned word, logic [31:0] data);
    effect_t effects[$];
    if (fault_total[HUB][MEM] == 0) begin
      cells[word] = data;
      cell_mirror[HUB][MEM][word] = data;
      return;
    end
    cells[word] = fault_write(HUB, MEM, word, cells[word], data, effects);
    cell_mirror[HUB][MEM][word] = cells[word];
    foreach (effects[i]) begin
      logic [31:0] value = cells[effects[i].word];
      if (effects[i].invert) value[effects[i].bit_index] = !value[effects[i].bit_index];
      else value[effects[i].bit_index] = effects[i].value;
      cells[effects[i].word] = fault_stuck(HUB, MEM, effects[i].word, value);
      cell_mirror[HUB][MEM][effects[i].word] = cells[effects[i].word];
    end
  endfunction

  // checks one access against the march; expect_data is what a read should return
  function automatic bit march_step(bit write, int unsigned addr, logic [31:0] data,
                                    output logic [31:0] expect_data);
    logic [10:0] elem;
    bit expect_write;
    int unsigned expect_addr;
    expect_data = 'x;
    if (pos_state == POS_LOST) return 1'b0;
    if (pos_state == POS_DONE) begin
      mem_error(HUB, $sformatf("mem %0d: access to %0d after the end of its march", MEM, addr));
      pos_state = POS_LOST;
      return 1'b0;
    end
    if (pos_state == POS_IDLE) begin
      mem_program(HUB, prog_elems, prog_backgrounds);
      if (prog_elems.size() == 0) begin
        mem_error(HUB, $sformatf("mem %0d: access with an empty march program", MEM));
        pos_state = POS_LOST;
        return 1'b0;
      end
      pos_state = POS_RUN;
      pos_bg = 0;
      pos_elem = 0;
      pos_addr = 0;
      pos_op = 0;
    end

    elem = prog_elems[pos_elem];
    expect_write = elem[2*pos_op];
    expect_addr = elem[10] ? WORDS - 1 - pos_addr : pos_addr;
    expect_data = march_data(HUB, prog_backgrounds[pos_bg], expect_addr, elem[2*pos_op+1]);
    if (write != expect_write || addr != expect_addr || (write && data !== expect_data)) begin
      mem_error(HUB, $sformatf(
                "mem %0d: %s %0d data %08h, expected %s %0d data %08h (background %0d element %0d op %0d)",
                MEM,
                write ? "write" : "read",
                addr,
                data,
                expect_write ? "write" : "read",
                expect_addr,
                expect_data,
                pos_bg,
                pos_elem,
                pos_op
                ));
      pos_state = POS_LOST;
      return 1'b0;
    end

    // next operation
    if (pos_op < elem[9:8]) begin
      pos_op++;
      return 1'b1;
    end
    pos_op = 0;
    if (pos_addr + 1 < WORDS) begin
      pos_addr++;
      return 1'b1;
    end
    pos_addr = 0;
    if (pos_elem + 1 < prog_elems.size()) begin
      pos_elem++;
      return 1'b1;
    end
    pos_elem = 0;
    if (pos_bg + 1 < prog_backgrounds.size()) begin
      pos_bg++;
      return 1'b1;
    end
    pos_state = POS_DONE;
    return 1'b1;
  endfunction

  // the hub's outputs are defined only from the first edge of its reset on
  always @(posedge i_clk) begin
    int unsigned word;
    bit in_march;
    logic [31:0] expect_data;
    logic [31:0] read_data;
    if (i_rst_n === 1'b1 && i_sel === 1'b1) begin
      if ($isunknown({i_we, i_addr}) || (i_we === 1'b1 && $isunknown(i_wdata))) begin
        mem_error(HUB, $sformatf("mem %0d: unknown write enable, address or data", MEM));
      end else if (i_addr >= WORDS) begin
        mem_error(HUB, $sformatf("mem %0d: selected with address %0d of %0d words", MEM, i_addr,
                                 WORDS));
      end else begin
        word = physical(i_addr);
        in_march = march_step(i_we, i_addr, i_wdata, expect_data);
        if (i_we) begin
          store(word, i_wdata);
        end else begin
          read_data = (fault_total[HUB][MEM] == 0) ? cells[word] :
              fault_stuck(HUB, MEM, word, cells[word]);
          o_rdata <= read_data;
          // the miscompare the hub will see, for what a stop or expiry finds
          if (in_march && read_data !== expect_data) mem_log_fail(HUB, MEM, i_addr >> COL_BITS);
        end
      end
    end

    // a chain operation comes before every pass
    if (i_rst_n === 1'b1 && i_rep_shift === 1'b1) begin
      pos_state = POS_IDLE;
      shift_reg <= {i_rep_sdi, shift_reg[ROW_W:1]};
    end
    if (i_rst_n === 1'b1 && i_rep_update === 1'b1) begin
      latch_en[HUB][MEM]  = shift_reg[ROW_W];
      latch_row[HUB][MEM] = 16'(shift_reg[ROW_W-1:0]);
    end
  end

endmodule

// the instances of one hub, their serial repair chain and its return path
module sbr_sram_set #(
    parameter int unsigned HUB = 0,
    parameter int unsigned NUM_MEMS = 8,
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned MEM_WORDS[NUM_MEMS] = '{default: 2048},
    parameter int unsigned COL_BITS = 2
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic [  ADDR_W-1:0]       i_tb_addr,
    input  logic [        31:0]       i_tb_wdata,
    input  logic                      i_tb_we,
    input  logic [NUM_MEMS-1:0]       i_tb_sel,
    output logic [NUM_MEMS-1:0][31:0] o_tb_rdata,
    input  logic                      i_rep_shift,
    input  logic                      i_rep_sdi,
    input  logic                      i_rep_update,
    output logic                      o_rep_sdo
);
  import sbr_mem_model_pkg::*;

  localparam int unsigned CHAIN_BITS = NUM_MEMS * (1 + ADDR_W - COL_BITS);

  logic [NUM_MEMS:0] chain;
  int unsigned flip_countdown = 0;
  int unsigned stuck = CHAIN_CLEAN;

  assign chain[0] = i_rep_sdi;

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    sbr_sram #(
        .HUB(HUB),
        .MEM(m),
        .WORDS(MEM_WORDS[m]),
        .ADDR_W(ADDR_W),
        .COL_BITS(COL_BITS)
    ) sram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_sel(i_tb_sel[m]),
        .i_we(i_tb_we),
        .i_addr(i_tb_addr),
        .i_wdata(i_tb_wdata),
        .o_rdata(o_tb_rdata[m]),
        .i_rep_shift(i_rep_shift),
        .i_rep_update(i_rep_update),
        .i_rep_sdi(chain[m]),
        .o_rep_sdo(chain[m+1])
    );
  end

  always_comb begin
    case (stuck)
      CHAIN_STUCK0: o_rep_sdo = 1'b0;
      CHAIN_STUCK1: o_rep_sdo = 1'b1;
      default: o_rep_sdo = chain[NUM_MEMS] ^ (flip_countdown == 1);
    endcase
  end

  always @(posedge i_clk) begin
    if (i_rst_n && $isunknown({i_tb_sel, i_rep_shift, i_rep_update})) begin
      mem_error(HUB, "test bus select or repair chain control unknown out of reset");
    end
    if (i_rst_n === 1'b1 && i_rep_update === 1'b1) chain_updates[HUB]++;
    if (i_rst_n === 1'b1 && i_rep_shift === 1'b1 && flip_countdown > 0)
      flip_countdown <= flip_countdown - 1;
    if (chain_flip_request[HUB]) begin
      chain_flip_request[HUB] = 1'b0;
      flip_countdown <= CHAIN_BITS + 1;
    end
    stuck <= chain_stuck[HUB];
  end

endmodule
