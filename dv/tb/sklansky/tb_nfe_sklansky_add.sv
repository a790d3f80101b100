module tb_nfe_sklansky_add;

  localparam int unsigned ROUNDS = 20000;

  int errors;
  int checks;

  logic [11:0] a12;
  logic [11:0] b12;
  logic [11:0] sum12;
  logic carry12;
  logic [40:0] a41;
  logic [40:0] b41;
  logic [40:0] sum41;
  logic carry41;
  logic [63:0] a64;
  logic [63:0] b64;
  logic [63:0] sum64;
  logic carry64;
  logic [4:0] a5;
  logic [4:0] b5;
  logic [4:0] sum5;
  logic carry5;

  nfe_sklansky_add #(
      .WIDTH(12)
  ) u_add12 (
      .a_i(a12),
      .b_i(b12),
      .sum_o(sum12),
      .carry_o(carry12)
  );

  nfe_sklansky_add #(
      .WIDTH(41)
  ) u_add41 (
      .a_i(a41),
      .b_i(b41),
      .sum_o(sum41),
      .carry_o(carry41)
  );

  nfe_sklansky_add #(
      .WIDTH(64)
  ) u_add64 (
      .a_i(a64),
      .b_i(b64),
      .sum_o(sum64),
      .carry_o(carry64)
  );

  nfe_sklansky_add #(
      .WIDTH(5)
  ) u_add5 (
      .a_i(a5),
      .b_i(b5),
      .sum_o(sum5),
      .carry_o(carry5)
  );

  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  // corner operands: zero, ones, single bits, alternating and carry-chain patterns
  function automatic logic [63:0] corner(int pick);
    unique case (pick % 10)
      0: return '0;
      1: return '1;
      2: return 64'd1;
      3: return 64'h8000_0000_0000_0000;
      4: return 64'h5555_5555_5555_5555;
      5: return 64'haaaa_aaaa_aaaa_aaaa;
      6: return 64'h0000_0001_0000_0000 - 64'd1;
      7: return 64'd1 << ($urandom() % 64);
      8: return ~(64'd1 << ($urandom() % 64));
      default: return random64();
    endcase
  endfunction

  task automatic apply(logic [63:0] a, logic [63:0] b);
    logic [64:0] ref64;
    logic [41:0] ref41;
    logic [12:0] ref12;
    logic [ 5:0] ref5;

    a64 = a;
    b64 = b;
    a41 = a[40:0];
    b41 = b[40:0];
    a12 = a[11:0];
    b12 = b[11:0];
    a5  = a[4:0];
    b5  = b[4:0];
    #1;
    ref64 = {1'b0, a} + {1'b0, b};
    ref41 = {1'b0, a[40:0]} + {1'b0, b[40:0]};
    ref12 = {1'b0, a[11:0]} + {1'b0, b[11:0]};
    ref5  = {1'b0, a[4:0]} + {1'b0, b[4:0]};
    checks++;
    if ({carry64, sum64} != ref64) begin
      errors++;
      $display("FAIL 64: %h + %h = %h carry %b, expected %h", a, b, sum64, carry64, ref64);
    end
    if ({carry41, sum41} != ref41) begin
      errors++;
      $display("FAIL 41: %h + %h = %h carry %b, expected %h", a41, b41, sum41, carry41, ref41);
    end
    if ({carry12, sum12} != ref12) begin
      errors++;
      $display("FAIL 12: %h + %h = %h carry %b, expected %h", a12, b12, sum12, carry12, ref12);
    end
    if ({carry5, sum5} != ref5) begin
      errors++;
      $display("FAIL 5: %h + %h = %h carry %b, expected %h", a5, b5, sum5, carry5, ref5);
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    void'($urandom(11));

    // every pair of corner patterns
    for (int x = 0; x < 10; x++) begin
      for (int y = 0; y < 10; y++) begin
        apply(corner(x), corner(y));
      end
    end

    // exhaustive at 5 bits
    for (int x = 0; x < 32; x++) begin
      for (int y = 0; y < 32; y++) begin
        apply({59'd0, 5'(x)}, {59'd0, 5'(y)});
      end
    end

    // random operands, and one operand the negation of the other
    for (int round = 0; round < ROUNDS; round++) begin
      logic [63:0] a;

      a = random64();
      apply(a, random64());
      apply(a, ~a);
      apply(a, -a);
      apply(corner($urandom()), random64());
    end

    if (errors == 0) $display("PASS nfe_sklansky_add: %0d checks", checks);
    else $display("FAIL nfe_sklansky_add: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
