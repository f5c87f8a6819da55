// Assertions on the data bank lanes, bound to every bl2_data
module bl2_data_chk #(
    parameter integer BANK_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire [3:0] lane_en,
    input wire [4*BANK_W-1:0] lane_bank
);

  // A bank does one beat per cycle, so no two lanes may name the same bank.
  genvar first;
  genvar second;
  generate
    for (first = 0; first < 4; first = first + 1) begin : g_first
      for (second = first + 1; second < 4; second = second + 1) begin : g_second
        a_bank_once :
        assert property (@(posedge clk) disable iff (!rst_n)
          (lane_en[first] && lane_en[second]) |->
          (lane_bank[first*BANK_W+:BANK_W] != lane_bank[second*BANK_W+:BANK_W]))
        else $error("bl2_data: lanes %0d and %0d both use one bank", first, second);
      end
    end
  endgenerate

endmodule

bind bl2_data bl2_data_chk #(
    .BANK_W(BANK_W)
) u_data_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lane_en({wr1_en, wr0_en, rd1_en, rd0_en}),
    .lane_bank({wr1_bank, wr0_bank, rd1_bank, rd0_bank})
);
