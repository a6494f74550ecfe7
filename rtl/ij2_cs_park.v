// Parked tile messages

module ij2_cs_park #(
    parameter WIDTH = 47,
    parameter DEPTH = 256,
    parameter ADDR_W = 8
) (
    input wire clk,
    input wire rst_n,

    // messages in, and out once the unit asks for them
    input wire in_valid,
    output wire in_ready,
    input wire [WIDTH-1:0] in_data,
    input wire release_open,
    output wire held,
    output wire out_valid,
    input wire out_ready,
    output wire [WIDTH-1:0] out_data,

    // errors
    output wire copy_unc,
    output wire both_unc,
    output wire err_cor
);

  localparam COUNT_W = ADDR_W + 1;
  localparam STATE_W = 2 * ADDR_W + COUNT_W + 4;
  localparam CHK_W = $clog2(WIDTH + $clog2(WIDTH) + 1) + 1;
  localparam CODE_W = WIDTH + CHK_W;
  localparam [COUNT_W-1:0] COUNT_LIMIT = DEPTH - 1;

  wire [STATE_W-1:0] state_q;
  reg [STATE_W-1:0] state_d;
  wire state_err;
  wire [ADDR_W-1:0] wr_ptr;
  wire [ADDR_W-1:0] rd_ptr;
  wire [COUNT_W-1:0] count;
  wire reading;
  wire head_valid;
  wire rd_pend;
  wire rd_valid;
  wire live_q;

  wire in_fire;
  wire out_fire;
  wire rd_issue;
  wire ram_en;
  wire ram_we;
  wire [ADDR_W-1:0] ram_addr;
  wire [CODE_W-1:0] ram_wcode;

  wire [WIDTH-1:0] copy_data[0:1];
  wire [1:0] copy_cor;
  wire [1:0] copy_bad;

  reg cor_q;
  reg copy_unc_q;
  reg both_unc_q;

  // hold the ready low until the first edge after reset
  ij2_live u_live (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q)
  );

  // One entry stays unused, so the write pointer never reaches the read pointer from behind.
  assign in_ready = live_q && (count < COUNT_LIMIT);
  assign in_fire = in_valid && in_ready;
  assign out_valid = head_valid;
  assign out_fire = head_valid && out_ready;
  assign held = (count != {COUNT_W{1'b0}});

  // Read the oldest message only once the unit releases parked messages. A write has the port first.
  assign rd_issue = release_open && !head_valid && !reading && (rd_ptr != wr_ptr) && !in_fire;
  assign ram_en = in_fire || rd_issue;
  assign ram_we = in_fire;
  assign ram_addr = in_fire ? wr_ptr : rd_ptr;

  // step pointers, occupancy and the read stages
  always @(*) begin
    state_d = state_q;
    if (in_fire) begin
      state_d[0+:ADDR_W] = wr_ptr + 1'b1;
    end
    if (rd_issue) begin
      state_d[ADDR_W+:ADDR_W] = rd_ptr + 1'b1;
    end
    if (in_fire && !out_fire) begin
      state_d[2*ADDR_W+:COUNT_W] = count + 1'b1;
    end else if (out_fire && !in_fire) begin
      state_d[2*ADDR_W+:COUNT_W] = count - 1'b1;
    end
    state_d[STATE_W-4] = rd_issue;
    state_d[STATE_W-3] = rd_pend;
    if (rd_issue) begin
      state_d[STATE_W-2] = 1'b1;
    end else if (rd_valid) begin
      state_d[STATE_W-2] = 1'b0;
    end
    if (rd_valid) begin
      state_d[STATE_W-1] = 1'b1;
    end else if (out_fire) begin
      state_d[STATE_W-1] = 1'b0;
    end
  end

  ij2_vote_bit #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .d(state_d),
      .q(state_q),
      .err(state_err)
  );

  assign wr_ptr = state_q[0+:ADDR_W];
  assign rd_ptr = state_q[ADDR_W+:ADDR_W];
  assign count = state_q[2*ADDR_W+:COUNT_W];
  assign rd_pend = state_q[STATE_W-4];
  assign rd_valid = state_q[STATE_W-3];
  assign reading = state_q[STATE_W-2];
  assign head_valid = state_q[STATE_W-1];

  // encode once for both copies
  ij2_secded_enc #(
      .DATA_W(WIDTH)
  ) u_enc (
      .data(in_data),
      .code(ram_wcode)
  );

  // Keep two copies, each a SECDED word of its own, because a damaged message would code
  // another tile or name another slot. Both read stages and the head hold the code word as read,
  // and the decoders sit behind the head, so no register on the way out is uncoded.
  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
      wire [CODE_W-1:0] ram_rcode;
      reg [CODE_W-1:0] read_code_q;
      reg [CODE_W-1:0] head_code_q;

      ij2_ram_sp #(
          .WIDTH (CODE_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk(clk),
          .en(ram_en),
          .we(ram_we),
          .addr(ram_addr),
          .wdata(ram_wcode),
          .rdata(ram_rcode)
      );

      always @(posedge clk) begin
        if (rd_pend) begin
          read_code_q <= ram_rcode;
        end
        if (rd_valid) begin
          head_code_q <= read_code_q;
        end
      end

      ij2_secded_dec #(
          .DATA_W(WIDTH)
      ) u_dec (
          .code(head_code_q),
          .data(copy_data[copy]),
          .err_cor(copy_cor[copy]),
          .err_unc(copy_bad[copy])
      );
    end
  endgenerate

  // take the first copy unless it is damaged
  assign out_data = (copy_bad[0] && !copy_bad[1]) ? copy_data[1] : copy_data[0];

  // Report a message once, in the cycle after it is taken. The head keeps it until the next read
  // arrives, three cycles later at the soonest, so the message still names its tile then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_q <= 1'b0;
      copy_unc_q <= 1'b0;
      both_unc_q <= 1'b0;
    end else begin
      cor_q <= out_fire && (|copy_cor);
      copy_unc_q <= out_fire && (|copy_bad);
      both_unc_q <= out_fire && (&copy_bad);
    end
  end

  assign copy_unc = copy_unc_q;
  assign both_unc = both_unc_q;
  assign err_cor = state_err || cor_q;

endmodule
