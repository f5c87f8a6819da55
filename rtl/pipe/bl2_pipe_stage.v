// Pass records and store data carried from P1 to P8
module bl2_pipe_stage #(
    parameter integer CORES = 16
) (
    clk,
    rst_n,
    grant_valid,
    grant_pass,
    direct_valid,
    direct_pass,
    cif_st_data,
    cif_st_mask,
    stage_valid,
    direct_p4,
    pass_p1,
    pass_p2,
    pass_p3,
    pass_p4,
    pass_p5,
    pass_p6,
    pass_p7,
    pass_p8,
    st_data_p6,
    st_mask_p6
);

  `include "bl2_pipe_fields.vh"

  input wire clk;
  input wire rst_n;
  input wire grant_valid;
  input wire [PASS_W-1:0] grant_pass;
  input wire direct_valid;  // a snoop tracker's direct read enters at P4
  input wire [PASS_W-1:0] direct_pass;
  input wire [255:0] cif_st_data;
  input wire [31:0] cif_st_mask;
  output reg [8:1] stage_valid;
  output reg direct_p4;
  output reg [PASS_W-1:0] pass_p1;
  output reg [PASS_W-1:0] pass_p2;
  output reg [PASS_W-1:0] pass_p3;
  output reg [PASS_W-1:0] pass_p4;
  output reg [PASS_W-1:0] pass_p5;
  output reg [PASS_W-1:0] pass_p6;
  output reg [PASS_W-1:0] pass_p7;
  output reg [PASS_W-1:0] pass_p8;
  output reg [255:0] st_data_p6;
  output reg [31:0] st_mask_p6;

  // PASS RECORDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 8'd0;
      direct_p4 <= 1'b0;
      pass_p1 <= {PASS_W{1'b0}};
      pass_p2 <= {PASS_W{1'b0}};
      pass_p3 <= {PASS_W{1'b0}};
      pass_p4 <= {PASS_W{1'b0}};
      pass_p5 <= {PASS_W{1'b0}};
      pass_p6 <= {PASS_W{1'b0}};
      pass_p7 <= {PASS_W{1'b0}};
      pass_p8 <= {PASS_W{1'b0}};
    end else begin
      // The arbiter offers a direct read only while P3 is empty.
      stage_valid <= {stage_valid[7:4], stage_valid[3] || direct_valid, stage_valid[2:1], grant_valid};
      direct_p4 <= direct_valid;
      pass_p1 <= grant_pass;
      pass_p2 <= pass_p1;
      pass_p3 <= pass_p2;
      pass_p4 <= direct_valid ? direct_pass : pass_p3;
      pass_p5 <= pass_p4;
      pass_p6 <= pass_p5;
      pass_p7 <= pass_p6;
      pass_p8 <= pass_p7;
    end
  end

  // STORE DATA
  // Store data is only used at the P6 merge, so it is carried without reset.
  reg [255:0] st_data_p1;
  reg [255:0] st_data_p2;
  reg [255:0] st_data_p3;
  reg [255:0] st_data_p4;
  reg [255:0] st_data_p5;
  reg [ 31:0] st_mask_p1;
  reg [ 31:0] st_mask_p2;
  reg [ 31:0] st_mask_p3;
  reg [ 31:0] st_mask_p4;
  reg [ 31:0] st_mask_p5;

  always @(posedge clk) begin
    st_data_p1 <= cif_st_data;
    st_mask_p1 <= cif_st_mask;
    st_data_p2 <= st_data_p1;
    st_mask_p2 <= st_mask_p1;
    st_data_p3 <= st_data_p2;
    st_mask_p3 <= st_mask_p2;
    st_data_p4 <= st_data_p3;
    st_mask_p4 <= st_mask_p3;
    st_data_p5 <= st_data_p4;
    st_mask_p5 <= st_mask_p4;
    st_data_p6 <= st_data_p5;
    st_mask_p6 <= st_mask_p5;
  end

endmodule
