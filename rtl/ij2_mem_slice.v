// Voted request slice

module ij2_mem_slice #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire             err
);

  wire             main_valid_q;
  wire             skid_valid_q;
  wire [WIDTH-1:0] main_data_q;
  wire [WIDTH-1:0] skid_data_q;
  reg              main_valid_d;
  reg              skid_valid_d;
  reg  [WIDTH-1:0] main_data_d;
  reg  [WIDTH-1:0] skid_data_d;

  wire             in_fire;
  wire             out_fire;
  wire             live_q;

  // hold the ready low until the first edge after reset
  ij2_live u_live (
      .clk  (clk),
      .rst_n(rst_n),
      .live (live_q)
  );

  assign in_ready = live_q & ~skid_valid_q;
  assign in_fire  = in_valid & in_ready;
  assign out_fire = main_valid_q & out_ready;

  // next main and skid words
  always @* begin
    main_valid_d = main_valid_q;
    skid_valid_d = skid_valid_q;
    main_data_d  = main_data_q;
    skid_data_d  = skid_data_q;
    if (out_fire || !main_valid_q) begin
      main_valid_d = skid_valid_q | in_fire;
      skid_valid_d = 1'b0;
      if (skid_valid_q) begin
        main_data_d = skid_data_q;
      end else if (in_fire) begin
        main_data_d = in_data;
      end
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
      skid_data_d  = in_data;
    end
  end

  // Every copy reloads from the majority each cycle, so a flipped address, length or ID bit is
  // outvoted before the burst leaves and cannot send it elsewhere.
  ij2_vote_bit #(
      .WIDTH(2 + 2 * WIDTH)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .d({main_valid_d, skid_valid_d, main_data_d, skid_data_d}),
      .q({main_valid_q, skid_valid_q, main_data_q, skid_data_q}),
      .err(err)
  );

  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

endmodule
