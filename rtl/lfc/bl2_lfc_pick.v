// Round-robin pick of one tracker's request into an output register held until taken
module bl2_lfc_pick #(
    parameter integer N = 48,
    parameter integer W = 8,
    parameter integer SLOTS = 1
) (
    clk,
    rst_n,
    req,
    fields,
    alt_valid,
    alt_fields,
    ready,
    out_valid,
    out_fields,
    pick,
    alt_pick,
    spare_valid,
    spare_fields
);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire [N*W-1:0] fields;
  input wire alt_valid;  // taken only when no tracker requests
  input wire [W-1:0] alt_fields;
  input wire ready;
  output wire out_valid;
  output wire [W-1:0] out_fields;
  output wire [N-1:0] pick;
  output wire alt_pick;
  output wire spare_valid;  // a pick waits behind the output register
  output wire [W-1:0] spare_fields;

  // GROUPS
  // The trackers are arbitrated in groups of up to eight, and a second round robin picks
  // among the groups that request. A flat 48-bit arbiter builds two carry chains of that
  // length, one for the grant and one for its mask update, which miss the clock. Tracker i
  // belongs to group i % GROUPS, so that with every tracker requesting the picks follow the
  // tracker order as a flat round robin would. A group's pointer moves only when its group
  // wins, so a waiting request is passed over fewer than N times when N is a multiple of eight.
  localparam integer GROUPS = (N + 7) / 8;

  reg valid_q;
  reg [W-1:0] fields_q;
  wire take = valid_q && ready;
  wire load;
  wire any_req = (req != {N{1'b0}});
  wire adv = load && any_req;
  wire [GROUPS-1:0] group_req;
  wire [GROUPS-1:0] group_grant;
  wire [GROUPS*W-1:0] group_fields;

  genvar group;
  genvar member;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer COUNT = (N - group + GROUPS - 1) / GROUPS;

      wire [COUNT-1:0] member_req;
      wire [COUNT-1:0] grant;
      wire group_adv = adv && group_grant[group];

      for (member = 0; member < COUNT; member = member + 1) begin : g_member
        assign member_req[member] = req[member*GROUPS+group];
        assign pick[member*GROUPS+group] = group_adv && grant[member];
      end

      bl2_rr_arb #(
          .N(COUNT)
      ) u_arb (
          .clk  (clk),
          .rst_n(rst_n),
          .req  (member_req),
          .adv  (group_adv),
          .grant(grant)
      );

      // MEMBER SELECT
      reg [W-1:0] member_sel;
      integer index;

      always @(*) begin
        member_sel = {W{1'b0}};
        for (index = 0; index < COUNT; index = index + 1) begin
          if (grant[index]) member_sel = member_sel | fields[(index*GROUPS+group)*W+:W];
        end
      end

      assign group_req[group] = (member_req != {COUNT{1'b0}});
      assign group_fields[group*W+:W] = member_sel;
    end
  endgenerate

  // GROUP SELECT
  bl2_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (group_req),
      .adv  (adv),
      .grant(group_grant)
  );

  reg [W-1:0] group_sel;
  integer slot;

  always @(*) begin
    group_sel = {W{1'b0}};
    for (slot = 0; slot < GROUPS; slot = slot + 1) begin
      if (group_grant[slot]) group_sel = group_sel | group_fields[slot*W+:W];
    end
  end

  // OUTPUT REGISTER
  // With two slots a pick is made whenever the spare slot is free, so neither the pick nor the
  // trackers' own state waits on ready, which comes late from the pass arbiter. The spare slot
  // moves up when the output register is taken, which keeps full throughput and the order.
  assign alt_pick = alt_valid && load && !any_req;

  wire incoming = adv || alt_pick;
  wire [W-1:0] in_fields = adv ? group_sel : alt_fields;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= 1'b0;
    else if (!valid_q || take) valid_q <= spare_valid || incoming;
  end

  // The fields are loaded whenever the register may take a pass, also when none comes, because
  // they are read only with the valid flag. The late pick of the second source then reaches
  // the valid flag alone.
  always @(posedge clk) begin
    if (!valid_q || take) fields_q <= spare_valid ? spare_fields : in_fields;
  end

  generate
    if (SLOTS > 1) begin : g_spare
      reg spare_valid_q;
      reg [W-1:0] spare_fields_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) spare_valid_q <= 1'b0;
        else spare_valid_q <= valid_q && !take && (spare_valid_q || incoming);
      end

      always @(posedge clk) begin
        if (!spare_valid_q) spare_fields_q <= in_fields;
      end

      assign load = !spare_valid_q;
      assign spare_valid = spare_valid_q;
      assign spare_fields = spare_fields_q;
    end else begin : g_single
      assign load = !valid_q || ready;
      assign spare_valid = 1'b0;
      assign spare_fields = {W{1'b0}};
    end
  endgenerate

  assign out_valid  = valid_q;
  assign out_fields = fields_q;

endmodule
