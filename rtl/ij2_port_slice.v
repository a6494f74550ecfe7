// Port register slice

module ij2_port_slice #(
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
    output wire             err_cor
);

  wire             main_valid_q;
  wire             skid_valid_q;
  reg              main_valid_d;
  reg              skid_valid_d;
  wire             in_ready_q;
  wire             out_valid_q;
  reg  [WIDTH-1:0] main_data_q;
  reg  [WIDTH-1:0] skid_data_q;
  wire             in_fire;
  wire             out_fire;
  wire             main_load;
  wire             flags_err;
  wire             port_err;

  // A handshake counts only as the neighbour saw it, on the voted port flags. A beat is taken
  // out only while the voted valid flag also holds one.
  assign in_fire   = in_valid & in_ready_q;
  assign out_fire  = out_valid_q & main_valid_q & out_ready;
  assign main_load = out_fire | ~main_valid_q;

  // step the valid flags
  always @* begin
    main_valid_d = main_valid_q;
    skid_valid_d = skid_valid_q;
    if (main_load) begin
      main_valid_d = skid_valid_q | in_fire;
      skid_valid_d = 1'b0;
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
    end
  end

  // vote the flags
  ij2_vote_bit #(
      .WIDTH(2)
  ) u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .d({main_valid_d, skid_valid_d}),
      .q({main_valid_q, skid_valid_q}),
      .err(flags_err)
  );

  // The port flags are voted too, and the majority gate is the only logic between their copies
  // and the port. It is glitch-free for a change of one copy, so a flipped copy never reaches the
  // neighbour. The ready stays low in reset and rises on the first edge after.
  ij2_vote_bit #(
      .WIDTH(2)
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .d({~skid_valid_d, main_valid_d}),
      .q({in_ready_q, out_valid_q}),
      .err(port_err)
  );

  assign err_cor = flags_err | port_err;

  // hold the words
  always @(posedge clk) begin
    if (main_load) begin
      if (skid_valid_q) begin
        main_data_q <= skid_data_q;
      end else if (in_fire) begin
        main_data_q <= in_data;
      end
    end
    if (in_fire && !main_load) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = main_data_q;

endmodule
