// Sensor front end, one pixel stream

module ij2_tb_sensor #(
    parameter int BAND = 0,
    parameter int MAX_SAMPLES = 1 << 20
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        tvalid,
    input  logic        tready,
    output logic [15:0] tdata,
    output logic        tuser,
    output logic        tlast
);
  import ij2_tb_pkg::*;

  typedef enum int {
    FAULT_NONE,
    FAULT_SHORT,
    FAULT_LONG,
    FAULT_SOF_EARLY,
    FAULT_NO_SOF
  } fault_e;

  typedef struct {
    string  source;
    int     width;
    int     height;
    int     gap;
    fault_e fault;
    int     fault_line;
    int     fault_count;
  } frame_t;

  logic [15:0] image[MAX_SAMPLES];
  frame_t frames[$];
  ij2_tb_rng rng = new(BAND + 1);

  // run-time settings
  int rate_pct = 100;
  int line_gap = 0;
  bit manual = 0;

  // status for the sequence
  int frames_sent = 0;
  int frames_cut = 0;
  bit busy = 0;
  longint samples_sent = 0;
  longint stall_cycles = 0;
  longint cycles = 0;
  longint first_sof_cycle = -1;
  longint last_taken_cycle = -1;

  // Stalls at least this long are printed with the sample they delayed
  localparam int LONG_HOLD = 256;

  string who;
  initial who = $sformatf("sensor%0d", BAND);

  always @(posedge clk) cycles++;

  function void reseed(int unsigned seed);
    rng = new(seed * 4 + BAND + 1);
  endfunction

  function void add_frame(string source, int width, int height, int gap);
    frame_t frame;
    if (width * height > MAX_SAMPLES) begin
      fail(who, $sformatf("frame %0dx%0d exceeds %0d samples", width, height, MAX_SAMPLES));
      return;
    end
    frame.source = source;
    frame.width = width;
    frame.height = height;
    frame.gap = gap;
    frame.fault = FAULT_NONE;
    frame.fault_line = 0;
    frame.fault_count = 0;
    frames.push_back(frame);
  endfunction

  // Attach a fault to the last queued frame
  function void add_fault(string kind, int line, int count);
    if (frames.size() == 0) begin
      fail(who, "fault given before any frame");
      return;
    end
    case (kind)
      "short": frames[$].fault = FAULT_SHORT;
      "long": frames[$].fault = FAULT_LONG;
      "sof_early": frames[$].fault = FAULT_SOF_EARLY;
      "no_sof": frames[$].fault = FAULT_NO_SOF;
      default: fail(who, {"unknown fault ", kind});
    endcase
    frames[$].fault_line = line;
    frames[$].fault_count = count;
  endfunction

  // Load a frame from a hex file or generate it
  function void load(frame_t frame);
    int words;
    words = frame.width * frame.height;
    if (frame.source == "ramp") begin
      for (int i = 0; i < words; i++) image[i] = 16'((i % frame.width) * 4095 / (frame.width > 1 ? frame.width - 1 : 1));
    end else if (frame.source == "zero") begin
      for (int i = 0; i < words; i++) image[i] = 16'd0;
    end else if (frame.source == "mid") begin
      for (int i = 0; i < words; i++) image[i] = 16'd2048;
    end else begin
      for (int i = 0; i < words; i++) image[i] = 16'hxxxx;
      $readmemh(frame.source, image, 0, words - 1);
      if ($isunknown(image[words-1])) fail(who, {"short or missing image file ", frame.source});
    end
  endfunction

  // Drive one sample and wait for its transfer. Bits 15:12 carry
  // noise because the input must ignore them.
  task automatic send(logic [11:0] sample, logic sof, logic eol, output bit aborted);
    int held;
    aborted = 0;
    while (rate_pct < 100 && !rng.percent(rate_pct)) begin
      idle();
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1;
        return;
      end
    end
    tvalid <= 1'b1;
    tdata  <= {4'(rng.next()), sample};
    tuser  <= sof;
    tlast  <= eol;
    if (sof && first_sof_cycle < 0) first_sof_cycle = cycles;
    held = 0;
    forever begin
      bit taken;
      @(negedge clk);
      taken = tready;
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1;
        return;
      end
      if (taken) break;
      stall_cycles++;
      held++;
    end
    if (held >= LONG_HOLD)
      note(who, $sformatf("held off %0d cycles before sample %0d%s", held, samples_sent, sof ? " (SOF)" : ""));
    last_taken_cycle = cycles;
    samples_sent++;
  endtask

  // Drive noise on the payload while tvalid is low
  function void idle();
    int unsigned noise;
    noise  = rng.next();
    tvalid <= 1'b0;
    tdata  <= noise[15:0];
    tuser  <= noise[16];
    tlast  <= noise[17];
  endfunction

  // Play one frame line by line
  task automatic play(frame_t frame, output bit aborted);
    int length;
    int lines;
    aborted = 0;
    lines = frame.height;
    if (frame.fault == FAULT_SOF_EARLY) lines = frame.fault_line;
    for (int y = 0; y < lines && !aborted; y++) begin
      length = frame.width;
      if (y == frame.fault_line && frame.fault == FAULT_SHORT) length -= frame.fault_count;
      if (y == frame.fault_line && frame.fault == FAULT_LONG) length += frame.fault_count;
      for (int x = 0; x < length && !aborted; x++) begin
        logic [11:0] sample;
        logic sof;
        sample = x < frame.width ? image[y*frame.width+x][11:0] : 12'(rng.next());
        sof = (x == 0 && y == 0 && frame.fault != FAULT_NO_SOF);
        send(sample, sof, x == length - 1, aborted);
      end
      for (int gap = 0; gap < line_gap && !aborted; gap++) begin
        idle();
        @(posedge clk);
        if (!rst_n) aborted = 1;
      end
    end
  endtask

  // Play queued frames; a reset drops the frame in progress
  initial begin
    tvalid = 1'b0;
    tdata  = 16'd0;
    tuser  = 1'b0;
    tlast  = 1'b0;
    forever begin
      frame_t frame;
      bit aborted;
      @(posedge clk);
      if (manual) continue;
      if (!rst_n || frames.size() == 0) begin
        idle();
        continue;
      end
      frame = frames.pop_front();
      busy = 1;
      load(frame);
      for (int gap = 0; gap < frame.gap && rst_n; gap++) @(posedge clk);
      note(who, $sformatf("frame %0d start (%0dx%0d, %s)", frames_sent, frame.width, frame.height,
                          frame.source));
      aborted = !rst_n;
      if (!aborted) play(frame, aborted);
      if (aborted) begin
        frames_cut++;
        note(who, "frame cut by reset");
      end else begin
        frames_sent++;
        note(who, $sformatf("frame %0d sent", frames_sent - 1));
      end
      idle();
      busy = 0;
    end
  end

  // Offer a sample without SOF and count the edges until it is taken
  task automatic offer_stray(input int limit, output int edges);
    manual = 1;
    tvalid <= 1'b1;
    tdata  <= 16'h0800;
    tuser  <= 1'b0;
    tlast  <= 1'b0;
    edges = 0;
    #0.1;
    forever begin
      bit taken;
      taken = tready;
      @(posedge clk);
      edges++;
      if (taken || edges >= limit) break;
      @(negedge clk);
    end
    idle();
    manual = 0;
  endtask
endmodule
