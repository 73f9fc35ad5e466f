module tb_bist;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned FULL_WORDS[8] = '{2048, 2048, 2048, 2048, 2048, 2048, 2048, 2048};
  localparam int unsigned MIXED_WORDS[4] = '{1024, 512, 1024, 256};
  localparam int unsigned PAIR_WORDS[2] = '{512, 256};
  localparam int unsigned WIDE_WORDS[16] = '{
      256,
      4,
      128,
      252,
      8,
      64,
      256,
      12,
      200,
      16,
      32,
      180,
      4,
      96,
      44,
      240
  };
  localparam int unsigned SINGLE_WORDS[1] = '{32};
  localparam int unsigned DEFAULT_WORDS[2] = '{512, 512};

  logic clk = 1'b0;
  always #5 clk = !clk;

  tb_bist_env #(
      .NUM_MEMS    (8),
      .ADDR_W      (11),
      .MEM_WORDS   (FULL_WORDS),
      .MEM_COL_BITS(2),
      .NAME        ("8x2048")
  ) u_env8 (
      .i_clk(clk)
  );

  tb_bist_env #(
      .NUM_MEMS    (4),
      .ADDR_W      (10),
      .MEM_WORDS   (MIXED_WORDS),
      .MEM_COL_BITS(3),
      .NAME        ("1024/512/1024/256")
  ) u_env4 (
      .i_clk(clk)
  );

  tb_bist_env #(
      .NUM_MEMS    (2),
      .ADDR_W      (9),
      .MEM_WORDS   (PAIR_WORDS),
      .MEM_COL_BITS(2),
      .NAME        ("512/256")
  ) u_env2 (
      .i_clk(clk)
  );

  tb_bist_env #(
      .NUM_MEMS    (16),
      .ADDR_W      (8),
      .MEM_WORDS   (WIDE_WORDS),
      .MEM_COL_BITS(2),
      .NAME        ("16 mixed")
  ) u_env16 (
      .i_clk(clk)
  );

  tb_bist_env #(
      .NUM_MEMS    (1),
      .ADDR_W      (5),
      .MEM_WORDS   (SINGLE_WORDS),
      .MEM_COL_BITS(1),
      .NAME        ("32")
  ) u_env1 (
      .i_clk(clk)
  );

  tb_bist_env #(
      .NUM_MEMS    (2),
      .ADDR_W      (9),
      .MEM_WORDS   (DEFAULT_WORDS),
      .MEM_COL_BITS(2),
      .SIZE_DEFAULT(1'b1),
      .NAME        ("2x512 default size")
  ) u_env_default (
      .i_clk(clk)
  );

  string test;
  int unsigned seed;
  bit known;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog expired", test);
      $fatal(1);
    end
  end

  function automatic int errors();
    return u_env8.errors + u_env4.errors + u_env2.errors + u_env16.errors + u_env1.errors +
        u_env_default.errors;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "unit_bist_march_c_k8";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    known = 1'b1;

    // the environments build their sram images at time zero
    #1;

    case (test)
      "unit_bist_march_c_k1": u_env8.test_march_c(8'b0000_1000, 1);
      "unit_bist_march_c_k2": u_env8.test_march_c(8'b0100_0010, 2);
      "unit_bist_march_c_k8": u_env8.test_march_c(8'b1111_1111, 8);
      "unit_bist_backgrounds": u_env4.test_backgrounds();
      "unit_bist_programs": begin
        u_env4.test_programs();
        u_env2.test_programs();
        u_env16.test_programs();
        u_env1.test_programs();
      end
      "unit_bist_drop": begin
        u_env4.test_drop(4'b0101);
        u_env2.test_drop(2'b01);
      end
      "unit_bist_stop": u_env8.test_stop();
      "unit_bist_reset": u_env4.test_reset();
      "unit_bist_reset_short": u_env4.test_reset_short();
      "unit_bist_random": begin
        u_env4.test_random(20);
        u_env2.test_random(20);
        u_env16.test_random(12);
        u_env1.test_random(20);
      end
      "unit_bist_default_size": u_env_default.test_full_size();
      default: known = 1'b0;
    endcase

    if (!known) begin
      $display("FAIL %s: no such test", test);
    end else if (errors() != 0) begin
      $display("FAIL %s: %0d errors", test, errors());
    end else begin
      $display("PASS %s", test);
    end
    $finish;
  end

endmodule
