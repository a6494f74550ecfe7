// Prefix bin pipeline testbench

`timescale 1ns / 1ps

module tb_pcrd_bin;

  localparam TAG_W = 16;
  localparam BIN_W = 11;
  localparam LATENCY = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic advance = 1'b0;
  logic in_valid = 1'b0;
  logic in_first = 1'b0;
  logic in_bad = 1'b0;
  logic [23:0] in_weighted = '0;
  logic [19:0] in_dlen = '0;
  logic [TAG_W-1:0] in_tag = '0;
  wire out_valid;
  wire out_first;
  wire [BIN_W-1:0] out_bin;
  wire [BIN_W-1:0] out_raw;
  wire [TAG_W-1:0] out_tag;

  int count;
  bit first_of[$];
  bit bad_of[$];
  logic [23:0] weighted_of[$];
  logic [19:0] dlen_of[$];
  logic [BIN_W-1:0] raw_of[$];
  logic [BIN_W-1:0] bin_of[$];
  int next_out = 0;
  int passed = 0;
  int failed = 0;
  int advance_percent = 100;
  int valid_percent = 100;
  int latency_seen = -1;
  int sent_at = -1;
  int advanced = 0;
  int cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  ij2_pcrd_bin #(
      .TAG_W(TAG_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_bad(in_bad),
      .in_weighted(in_weighted),
      .in_dlen(in_dlen),
      .in_tag(in_tag),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_bin(out_bin),
      .out_raw(out_raw),
      .out_tag(out_tag)
  );

  bind ij2_pcrd_bin ij2_pcrd_bin_chk #(
      .TAG_W(TAG_W)
  ) u_chk (.*);

  // compare each result in order
  always @(posedge clk) begin
    if (rst_n && advance && out_valid) begin
      if (next_out >= count) begin
        failed++;
        $error("tb_pcrd_bin: result beyond the stream, tag %0d", out_tag);
      end else if (out_tag !== TAG_W'(next_out) || out_first !== first_of[next_out] ||
                   out_raw !== raw_of[next_out] || out_bin !== bin_of[next_out]) begin
        failed++;
        $error("tb_pcrd_bin: segment %0d (W %06x dL %05x bad %0d): tag %0d raw %03x bin %03x, expected raw %03x bin %03x",
               next_out, weighted_of[next_out], dlen_of[next_out], bad_of[next_out], out_tag,
               out_raw, out_bin, raw_of[next_out], bin_of[next_out]);
        next_out++;
      end else begin
        passed++;
        next_out++;
      end
      if (latency_seen < 0 && out_tag == 0 && sent_at >= 0) latency_seen = advanced - sent_at;
    end
  end

  // count advancing edges for the latency of the first segment

  always @(posedge clk) begin
    if (rst_n && advance) advanced <= advanced + 1;
  end

  task automatic run_stream(input string label);
    int sent = 0;
    next_out = 0;
    @(negedge clk);
    while (next_out < count) begin
      advance = ($urandom_range(99) < advance_percent);
      if (sent < count && $urandom_range(99) < valid_percent) begin
        in_valid = 1'b1;
        in_first = first_of[sent];
        in_bad = bad_of[sent];
        in_weighted = weighted_of[sent];
        in_dlen = dlen_of[sent];
        in_tag = TAG_W'(sent);
      end else begin
        in_valid = 1'b0;
        in_weighted = $urandom();
        in_dlen = $urandom();
        in_first = $urandom();
        in_bad = $urandom();
      end
      if (sent == 0 && advance && in_valid && sent_at < 0) sent_at = advanced;
      @(posedge clk);
      if (advance && in_valid) sent++;
      @(negedge clk);
      if (cycle > 40 * count + 1000) begin
        failed++;
        $error("tb_pcrd_bin: %s stalled at segment %0d", label, next_out);
        break;
      end
    end
    in_valid = 1'b0;
    $display("tb_pcrd_bin: %s done, %0d segments, %0d passed, %0d failed so far", label, count,
             passed, failed);
  endtask

  initial begin
    int fd;
    string cases_file;
    if (!$value$plusargs("cases=%s", cases_file)) cases_file = "bins.txt";
    fd = $fopen(cases_file, "r");
    if (fd == 0) begin
      $display("tb_pcrd_bin: 0 passed, 1 failed");
      $fatal(1, "tb_pcrd_bin: cannot open %s", cases_file);
    end
    void'($fscanf(fd, "%d\n", count));
    for (int index = 0; index < count; index++) begin
      int first, bad;
      logic [23:0] weighted;
      logic [19:0] dlen;
      logic [BIN_W-1:0] raw, bin;
      if ($fscanf(fd, "%d %d %h %h %h %h\n", first, bad, weighted, dlen, raw, bin) != 6) begin
        $fatal(1, "tb_pcrd_bin: %s ends at line %0d", cases_file, index + 2);
      end
      first_of.push_back(first[0]);
      bad_of.push_back(bad[0]);
      weighted_of.push_back(weighted);
      dlen_of.push_back(dlen);
      raw_of.push_back(raw);
      bin_of.push_back(bin);
    end
    $fclose(fd);
    $display("tb_pcrd_bin: %0d segments read from %s", count, cases_file);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    advance_percent = 100;
    valid_percent = 100;
    run_stream("full rate");
    if (latency_seen != LATENCY) begin
      failed++;
      $error("tb_pcrd_bin: latency %0d advancing cycles, expected %0d", latency_seen, LATENCY);
    end else begin
      $display("tb_pcrd_bin: latency %0d advancing cycles", latency_seen);
    end

    advance_percent = 100;
    valid_percent = 60;
    run_stream("bubbles");

    advance_percent = 55;
    valid_percent = 80;
    run_stream("held advance");

    // a reset in the middle of a stream must leave no valid behind
    advance = 1'b1;
    in_valid = 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b0;
    in_valid = 1'b0;
    @(posedge clk);
    if (out_valid !== 1'b0) begin
      failed++;
      $error("tb_pcrd_bin: valid output during reset");
    end
    rst_n <= 1'b1;
    repeat (LATENCY + 2) @(posedge clk);
    if (out_valid !== 1'b0) begin
      failed++;
      $error("tb_pcrd_bin: valid output after reset with no input");
    end
    advance_percent = 90;
    valid_percent = 90;
    run_stream("after reset");

    $display("tb_pcrd_bin: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_pcrd_bin: FAILED");
    $finish;
  end

endmodule
