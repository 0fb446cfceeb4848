module ldsp_secded_check #(
    parameter int K = 32,
    parameter int WORDS = 24,
    parameter int DOUBLES = 3000
) (
    output logic done,
    output int   errors
);

  localparam int R = (K == 64) ? 8 : 7;

  logic [K-1:0] enc_data;
  logic         enc_poison;
  logic [R-1:0] enc_check;
  logic [K-1:0] dec_data;
  logic [R-1:0] dec_check;
  logic [R-1:0] dec_syn;
  logic         dec_ce;
  logic         dec_ue;
  logic [K-1:0] dec_data_out;
  logic [R-1:0] dec_check_out;

  ldsp_secded_enc #(
      .K(K)
  ) u_enc (
      .data_i  (enc_data),
      .poison_i(enc_poison),
      .check_o (enc_check)
  );

  ldsp_secded_dec #(
      .K(K)
  ) u_dec (
      .data_i (dec_data),
      .check_i(dec_check),
      .syn_o  (dec_syn),
      .ce_o   (dec_ce),
      .ue_o   (dec_ue),
      .data_o (dec_data_out),
      .check_o(dec_check_out)
  );

  // REFERENCE CODE
  // Weight-3 values are listed by choosing three bit positions and then sorted,
  // weight-5 values by scanning upward; field K is the poison pattern.
  logic [R-1:0] column[0:K];

  function automatic void build_columns();
    logic [R-1:0] weight3[$];
    int n;
    for (int a = 0; a < R; a++)
    for (int b = a + 1; b < R; b++)
    for (int c = b + 1; c < R; c++) weight3.push_back(R'((1 << a) | (1 << b) | (1 << c)));
    weight3.sort();
    n = 0;
    foreach (weight3[i]) begin
      if (n <= K) column[n] = weight3[i];
      n++;
    end
    for (int value = 1; value < (1 << R) && n <= K; value++) begin
      if ($countones(value) == 5) begin
        column[n] = R'(value);
        n++;
      end
    end
  endfunction

  function automatic logic [R-1:0] ref_check(logic [K-1:0] data);
    logic [R-1:0] check = '0;
    for (int j = 0; j < K; j++) if (data[j]) check ^= column[j];
    return check;
  endfunction

  function automatic logic [K-1:0] random_data();
    logic [63:0] wide = {$urandom, $urandom};
    return wide[K-1:0];
  endfunction

  // EXPECTED DECODE
  // kind: 0 clean, 1 correctable, 2 uncorrectable
  task automatic check_decode(input logic [K-1:0] data, input logic [R-1:0] check,
                              input logic [K-1:0] good_data, input logic [R-1:0] good_check,
                              input int kind, input string what);
    logic [R-1:0] syn;
    dec_data  = data;
    dec_check = check;
    #1;
    syn = check ^ ref_check(data);
    if (dec_syn !== syn) begin
      errors++;
      if (errors < 10) $display("K=%0d %s: syndrome %h, expected %h", K, what, dec_syn, syn);
    end
    if (dec_ce !== (kind == 1) || dec_ue !== (kind == 2)) begin
      errors++;
      if (errors < 10)
        $display(
            "K=%0d %s: ce %b ue %b, expected kind %0d (data %h check %h)",
            K,
            what,
            dec_ce,
            dec_ue,
            kind,
            data,
            check
        );
    end
    if (kind < 2 && (dec_data_out !== good_data || dec_check_out !== good_check)) begin
      errors++;
      if (errors < 10)
        $display(
            "K=%0d %s: corrected %h/%h, expected %h/%h",
            K,
            what,
            dec_data_out,
            dec_check_out,
            good_data,
            good_check
        );
    end
  endtask

  task automatic check_encode(input logic [K-1:0] data, input logic poison,
                              output logic [R-1:0] check);
    logic [R-1:0] expected;
    expected   = ref_check(data) ^ (poison ? column[K] : '0);
    enc_data   = data;
    enc_poison = poison;
    #1;
    if (enc_check !== expected) begin
      errors++;
      if (errors < 10)
        $display(
            "K=%0d encode %h poison %b: %h, expected %h", K, data, poison, enc_check, expected
        );
    end
    check = expected;
  endtask

  initial begin
    logic [K-1:0] data;
    logic [R-1:0] check;
    int first;
    int second;
    done   = 1'b0;
    errors = 0;
    build_columns();

    // REFERENCE AGAINST WORKED NUMBERS
    if (K == 32 && (column[0] != 7'h07 || column[10] != 7'h23 || column[31] != 7'h62
        || column[32] != 7'h64)) begin
      errors++;
      $display("K=32 reference columns disagree with the code definition");
    end
    if ((K == 40 && column[K] != 7'h3e) || (K == 64 && column[K] != 8'h5b)) begin
      errors++;
      $display("K=%0d reference poison pattern %h is wrong", K, column[K]);
    end

    for (int word = 0; word < WORDS; word++) begin
      case (word)
        0: data = '0;
        1: data = '1;
        default: data = random_data();
      endcase

      // CLEAN AND SINGLE FLIPS
      check_encode(data, 1'b0, check);
      check_decode(data, check, data, check, 0, "clean");
      for (int bit_index = 0; bit_index < K; bit_index++) begin
        check_decode(data ^ (K'(1) << bit_index), check, data, check, 1, "data flip");
      end
      for (int bit_index = 0; bit_index < R; bit_index++) begin
        check_decode(data, check ^ (R'(1) << bit_index), data, check, 1, "check flip");
      end

      // POISON AND POISON PLUS ONE FLIP
      check_encode(data, 1'b1, check);
      check_decode(data, check, data, check, 2, "poison");
      for (int bit_index = 0; bit_index < K; bit_index++) begin
        check_decode(data ^ (K'(1) << bit_index), check, data, check, 2, "poison data flip");
      end
      for (int bit_index = 0; bit_index < R; bit_index++) begin
        check_decode(data, check ^ (R'(1) << bit_index), data, check, 2, "poison check flip");
      end
    end

    // RANDOM DOUBLE FLIPS
    for (int trial = 0; trial < DOUBLES; trial++) begin
      logic [K+R-1:0] word;
      data  = random_data();
      check = ref_check(data);
      first = $urandom_range(K + R - 1);
      do second = $urandom_range(K + R - 1); while (second == first);
      word = {check, data};
      word[first] = ~word[first];
      word[second] = ~word[second];
      check_decode(word[K-1:0], word[K+R-1:K], data, check, 2, "double flip");
    end

    $display("K=%0d: %0d errors", K, errors);
    done = 1'b1;
  end

endmodule
