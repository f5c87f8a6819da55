// Unit test of the CRC-16/CCITT update against the published check values and a bitwise model

module tb_crc16;

  localparam [71:0] CHECK_STRING = "123456789";

  reg [15:0] crc8_in;
  reg [7:0] byte_in;
  wire [15:0] crc8_out;
  reg [15:0] crc72_in;
  wire [15:0] crc72_out;
  reg [15:0] crc256_in;
  reg [255:0] beat_in;
  wire [15:0] crc256_out;

  integer errors = 0;
  integer checks = 0;

  bl2_crc16 #(
      .DATA_W(8)
  ) u_crc8 (
      .crc_in(crc8_in),
      .data(byte_in),
      .crc_out(crc8_out)
  );

  bl2_crc16 #(
      .DATA_W(72)
  ) u_crc72 (
      .crc_in(crc72_in),
      .data(CHECK_STRING),
      .crc_out(crc72_out)
  );

  bl2_crc16 #(
      .DATA_W(256)
  ) u_crc256 (
      .crc_in(crc256_in),
      .data(beat_in),
      .crc_out(crc256_out)
  );

  // REFERENCE
  // Byte-wise CCITT update, polynomial 0x1021, no reflection.
  function automatic [15:0] ref_byte(input [15:0] crc, input [7:0] data);
    crc = crc ^ {data, 8'h00};
    for (int i = 0; i < 8; i++) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
    return crc;
  endfunction

  task automatic expect_crc(input [15:0] got, input [15:0] want, input string what);
    checks++;
    if (got !== want) begin
      errors++;
      $error("crc16 %s: %04h, expected %04h", what, got, want);
    end
  endtask

  initial begin
    reg [15:0] crc;

    // PUBLISHED CHECK VALUES
    // The string "123456789" gives 29B1 from FFFF (CCITT-FALSE) and 31C3 from 0000 (XMODEM).
    crc72_in = 16'hFFFF;
    #1 expect_crc(crc72_out, 16'h29B1, "check string from FFFF, one word");
    crc72_in = 16'h0000;
    #1 expect_crc(crc72_out, 16'h31C3, "check string from 0000, one word");

    crc = 16'hFFFF;
    for (int i = 8; i >= 0; i--) begin
      crc8_in = crc;
      byte_in = CHECK_STRING[i*8+:8];
      #1 crc = crc8_out;
    end
    expect_crc(crc, 16'h29B1, "check string from FFFF, byte steps");

    // RANDOM BEATS
    for (int n = 0; n < 500; n++) begin
      reg [15:0] want;
      for (int w = 0; w < 8; w++) beat_in[w*32+:32] = $urandom();
      crc256_in = 16'($urandom());
      want = crc256_in;
      for (int i = 31; i >= 0; i--) want = ref_byte(want, beat_in[i*8+:8]);
      #1 expect_crc(crc256_out, want, "random 256-bit beat");
    end

    if (errors == 0) begin
      $display("tb_crc16: PASS, %0d values checked", checks);
    end else begin
      $display("tb_crc16: FAIL, %0d errors in %0d values", errors, checks);
      $fatal(1, "tb_crc16 failed");
    end
    $finish;
  end

endmodule
