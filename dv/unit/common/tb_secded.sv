module tb_secded #(
    parameter int DATA_W = 37,
    parameter int WORDS  = 300
) (
    input  logic clk,
    input  logic enable,
    output logic done
);

  localparam int HAMMING_W = hamming_width();
  localparam int CODE_W = DATA_W + HAMMING_W + 1;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] codeword;
  logic [CODE_W-1:0] received;
  logic [DATA_W-1:0] decoded;
  logic corrected;
  logic uncorrectable;

  kmr_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .s_data(data),
      .m_codeword(codeword)
  );

  kmr_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .s_codeword(received),
      .m_data(decoded),
      .m_corrected(corrected),
      .m_uncorrectable(uncorrectable)
  );

  int singles = 0;
  int doubles = 0;
  int multiples = 0;
  int miscorrected = 0;

  function automatic int hamming_width();
    int width = 0;
    while (2 ** width < DATA_W + width + 1) width++;
    return width;
  endfunction

  task automatic fail(input string reason);
    $display("TEST FAILED: secded %0d: %s", DATA_W, reason);
    $fatal(1, "secded");
  endtask

  // classic hamming: data fills the positions that are not powers of two, parity k covers positions with bit k set
  function automatic logic [CODE_W-1:0] reference_encode(input logic [DATA_W-1:0] value);
    logic [HAMMING_W-1:0] parity = '0;
    int position = 2;
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      do position++; while ((position & (position - 1)) == 0);
      if (value[data_bit]) parity ^= HAMMING_W'(position);
    end
    return {^value ^ ^parity, parity, value};
  endfunction

  // hamming position of every codeword bit, zero for the overall parity bit
  function automatic int position_of(input int codeword_bit);
    int position = 2;
    if (codeword_bit >= DATA_W)
      return codeword_bit == CODE_W - 1 ? 0 : 2 ** (codeword_bit - DATA_W);
    for (int data_bit = 0; data_bit <= codeword_bit; data_bit++) begin
      do position++; while ((position & (position - 1)) == 0);
    end
    return position;
  endfunction

  // syndrome and overall parity decide, a syndrome that names no position is uncorrectable
  task automatic reference_decode(input logic [CODE_W-1:0] value, output logic [DATA_W-1:0] fixed,
                                  output logic single, output logic multiple);
    int   syndrome = 0;
    int   flipped = -1;
    logic parity = ^value;
    for (int codeword_bit = 0; codeword_bit < CODE_W; codeword_bit++) begin
      if (value[codeword_bit]) syndrome ^= position_of(codeword_bit);
    end
    for (int codeword_bit = 0; codeword_bit < CODE_W; codeword_bit++) begin
      if (parity && position_of(codeword_bit) == syndrome) flipped = codeword_bit;
    end
    fixed = value[DATA_W-1:0];
    if (flipped >= 0 && flipped < DATA_W) fixed[flipped] = !fixed[flipped];
    single   = parity && flipped >= 0;
    multiple = parity ? flipped < 0 : syndrome != 0;
  endtask

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W+31:0] value;
    for (int chunk = 0; chunk < DATA_W; chunk += 32) value[chunk+:32] = $urandom();
    return value[DATA_W-1:0];
  endfunction

  task automatic check_word(input logic [DATA_W-1:0] value, input bit all_pairs);
    logic [CODE_W-1:0] expected;
    logic [CODE_W-1:0] one = CODE_W'(1);
    int first;
    int second;

    expected = reference_encode(value);
    data = value;
    received = expected;
    #1;
    if (codeword != expected)
      fail($sformatf("data %h encoded %h, expected %h", value, codeword, expected));
    if (decoded != value || corrected || uncorrectable)
      fail($sformatf("clean codeword %h decoded with a flag", expected));

    // every single-bit error
    for (int position = 0; position < CODE_W; position++) begin
      received = expected ^ (one << position);
      #1;
      if (decoded != value || !corrected || uncorrectable) begin
        fail($sformatf(
             "codeword %h with bit %0d flipped: data %h, corrected %0d, uncorrectable %0d",
             expected,
             position,
             decoded,
             corrected,
             uncorrectable
             ));
      end
      singles++;
    end

    // double-bit errors, every pair or a random sample
    for (int pair = 0; pair < (all_pairs ? CODE_W * (CODE_W - 1) / 2 : 2 * CODE_W); pair++) begin
      if (all_pairs) begin
        if (pair == 0) begin
          first  = 0;
          second = 1;
        end else if (second == CODE_W - 1) begin
          first++;
          second = first + 1;
        end else begin
          second++;
        end
      end else begin
        first = $urandom_range(CODE_W - 1);
        do second = $urandom_range(CODE_W - 1); while (second == first);
      end
      received = expected ^ (one << first) ^ (one << second);
      #1;
      if (corrected || !uncorrectable) begin
        fail($sformatf(
             "codeword %h with bits %0d and %0d flipped: corrected %0d, uncorrectable %0d",
             expected,
             first,
             second,
             corrected,
             uncorrectable
             ));
      end
      doubles++;
    end

    // three to five random bits against the reference decoder
    for (int trial = 0; trial < CODE_W; trial++) begin
      logic [CODE_W-1:0] pattern = '0;
      logic [DATA_W-1:0] fixed;
      logic single;
      logic multiple;
      int flips = $urandom_range(3, 5);
      while ($countones(
          pattern
      ) < flips && $countones(
          pattern
      ) < CODE_W)
      pattern[$urandom_range(CODE_W-1)] = 1'b1;
      received = expected ^ pattern;
      reference_decode(received, fixed, single, multiple);
      #1;
      if (corrected != single || uncorrectable != multiple || (!multiple && decoded != fixed)) begin
        fail($sformatf(
             "codeword %h with %0d bits flipped: data %h, corrected %0d, uncorrectable %0d, expected %h %0d %0d",
             expected,
             flips,
             decoded,
             corrected,
             uncorrectable,
             fixed,
             single,
             multiple
             ));
      end
      multiples++;
      if (single) miscorrected++;
    end
  endtask

  initial begin
    done = 1'b0;
    data = '0;
    received = '0;
    wait (enable);
    @(negedge clk);
    if ($bits(
            codeword
        ) != $bits(
            u_enc.m_codeword
        ) || $bits(
            received
        ) != $bits(
            u_dec.s_codeword
        )) begin
      fail($sformatf("codeword width %0d, expected %0d", $bits(u_enc.m_codeword), CODE_W));
    end

    check_word('0, 1'b1);
    check_word('1, 1'b1);
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) check_word(DATA_W'(1) << data_bit, 1'b0);
    for (int word = 0; word < WORDS; word++) check_word(random_data(), word < 2);

    $display(
        "secded %0d: %0d check bits, %0d single, %0d double and %0d wider errors injected, %0d wider ones miscorrected",
        DATA_W, HAMMING_W + 1, singles, doubles, multiples, miscorrected);
    done = 1'b1;
  end

endmodule
