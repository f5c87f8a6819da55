// Unit test of the SECDED encoder and decoder at several data widths

module secded_case #(
    parameter integer DATA_W = 64,
    parameter integer WORDS = 200,
    parameter integer PAIR_WORDS = 8
) ();

  localparam integer CODE_W = DATA_W + 8;

  reg [DATA_W-1:0] enc_data;
  wire [7:0] enc_check;
  reg [DATA_W-1:0] dec_data;
  reg [7:0] dec_check;
  wire [DATA_W-1:0] dec_out;
  wire [7:0] dec_syndrome;
  wire dec_sbe;
  wire dec_dbe;

  integer errors = 0;
  integer checks = 0;
  bit done = 0;

  bl2_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(enc_data),
      .check(enc_check)
  );

  bl2_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data(dec_data),
      .check(dec_check),
      .data_out(dec_out),
      .syndrome(dec_syndrome),
      .sbe(dec_sbe),
      .dbe(dec_dbe)
  );

  // REFERENCE ENCODER
  // Data bit i sits at the i-th Hamming position that is not a power of two, counting from 1.
  // Check bit k < 7 is the parity of the data bits whose position has bit k set, and check
  // bit 7 is the parity of the data and the other seven check bits.
  function automatic [7:0] ref_check(input [DATA_W-1:0] data);
    int position;
    int index;
    reg [7:0] check;
    check = 8'd0;
    position = 0;
    index = 0;
    while (index < DATA_W) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        for (int k = 0; k < 7; k++) if (position[k]) check[k] ^= data[index];
        index++;
      end
    end
    check[7] = ^{data, check[6:0]};
    return check;
  endfunction

  // True when a Hamming syndrome names a bit of the code: zero, a check bit or a data bit.
  function automatic bit ref_valid_position(input int syndrome);
    int position;
    int index;
    if ((syndrome & (syndrome - 1)) == 0) return 1;
    position = 0;
    index = 0;
    while (index < DATA_W) begin
      position++;
      if ((position & (position - 1)) != 0) index++;
    end
    return syndrome <= position;
  endfunction

  function automatic [DATA_W-1:0] random_word();
    reg [DATA_W-1:0] word;
    for (int chunk = 0; chunk < DATA_W; chunk += 32) word = {word, $urandom()};
    return word;
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("secded DATA_W=%0d: %s", DATA_W, what);
  endtask

  // Flip code bits a and b of a word (b < 0 flips only a) and decode it.
  task automatic decode_flipped(input [DATA_W-1:0] data, input [7:0] check, input int a,
                                input int b);
    reg [CODE_W-1:0] code;
    code = {check, data};
    code[a] = ~code[a];
    if (b >= 0) code[b] = ~code[b];
    dec_data = code[DATA_W-1:0];
    dec_check = code[CODE_W-1:DATA_W];
    #1;
    checks++;
  endtask

  initial begin
    reg [DATA_W-1:0] word;
    reg [7:0] check;
    #1;

    // CLEAN WORDS AND SINGLE FLIPS
    for (int n = 0; n < WORDS; n++) begin
      word = (n == 0) ? '0 : (n == 1) ? '1 : random_word();
      enc_data = word;
      #1;
      check = enc_check;
      if (check !== ref_check(word)) fail($sformatf("check %02h, reference %02h", check, ref_check(word)));

      dec_data = word;
      dec_check = check;
      #1;
      checks++;
      if (dec_sbe !== 1'b0 || dec_dbe !== 1'b0 || dec_syndrome !== 8'd0 || dec_out !== word)
        fail("clean word flagged or changed");

      for (int a = 0; a < CODE_W; a++) begin
        decode_flipped(word, check, a, -1);
        if (dec_sbe !== 1'b1 || dec_dbe !== 1'b0) fail($sformatf("single flip of bit %0d not flagged as single", a));
        if (dec_out !== word) fail($sformatf("single flip of bit %0d not corrected", a));
      end
    end

    // EVERY DOUBLE FLIP ON A FEW WORDS
    for (int n = 0; n < PAIR_WORDS; n++) begin
      word = random_word();
      check = ref_check(word);
      for (int a = 0; a < CODE_W; a++) begin
        for (int b = a + 1; b < CODE_W; b++) begin
          decode_flipped(word, check, a, b);
          if (dec_dbe !== 1'b1 || dec_sbe !== 1'b0)
            fail($sformatf("double flip of bits %0d and %0d not flagged as double", a, b));
        end
      end
    end

    // RANDOM DOUBLE FLIPS
    for (int n = 0; n < WORDS; n++) begin
      int a;
      int b;
      word = random_word();
      check = ref_check(word);
      a = $urandom_range(CODE_W - 1);
      b = (a + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
      decode_flipped(word, check, a, b);
      if (dec_dbe !== 1'b1 || dec_sbe !== 1'b0)
        fail($sformatf("double flip of bits %0d and %0d not flagged as double", a, b));
    end

    // TRIPLE FLIPS
    // Three flips look like one to the code. Only a syndrome that names no code bit can be
    // reported as uncorrectable, and the decoder must then not also claim a correction.
    for (int n = 0; n < WORDS * 4; n++) begin
      int a;
      int b;
      int c;
      reg [CODE_W-1:0] code;
      reg [7:0] syndrome;
      word = random_word();
      check = ref_check(word);
      a = $urandom_range(CODE_W - 1);
      b = (a + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
      do c = $urandom_range(CODE_W - 1); while (c == a || c == b);
      code = {check, word};
      code[c] = ~code[c];
      decode_flipped(code[DATA_W-1:0], code[CODE_W-1:DATA_W], a, b);
      syndrome = ref_check(dec_data) ^ dec_check;
      if (ref_valid_position(int'(syndrome[6:0]))) begin
        if (dec_sbe !== 1'b1 || dec_dbe !== 1'b0)
          fail($sformatf("triple flip %0d %0d %0d with a code syndrome not flagged as single", a, b, c));
      end else begin
        if (dec_dbe !== 1'b1 || dec_sbe !== 1'b0)
          fail($sformatf("triple flip %0d %0d %0d with a stray syndrome not flagged as double", a, b, c));
      end
    end

    // INVERTED CHECK BITS
    for (int n = 0; n < WORDS; n++) begin
      word = random_word();
      dec_data = word;
      dec_check = ~ref_check(word);
      #1;
      checks++;
      if (dec_dbe !== 1'b1 || dec_sbe !== 1'b0) fail("inverted check bits not flagged as double");
    end

    done = 1;
  end

endmodule

module tb_secded;

  secded_case #(.DATA_W(64)) u_w64 ();
  secded_case #(.DATA_W(48)) u_w48 ();
  secded_case #(.DATA_W(120), .PAIR_WORDS(4)) u_w120 ();
  secded_case #(.DATA_W(15), .PAIR_WORDS(16)) u_w15 ();

  initial begin
    int errors;
    int checks;
    wait (u_w64.done && u_w48.done && u_w120.done && u_w15.done);
    errors = u_w64.errors + u_w48.errors + u_w120.errors + u_w15.errors;
    checks = u_w64.checks + u_w48.checks + u_w120.checks + u_w15.checks;
    if (errors == 0) begin
      $display("tb_secded: PASS, %0d decodes checked", checks);
    end else begin
      $display("tb_secded: FAIL, %0d errors in %0d decodes", errors, checks);
      $fatal(1, "tb_secded failed");
    end
    $finish;
  end

endmodule
