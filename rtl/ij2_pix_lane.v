// Pixel input lane of one band

`include "ij2_widths.vh"

module ij2_pix_lane (
    input wire clk,
    input wire rst_n,
    input wire [`IJ2_BAND_W-1:0] band_id,

    // settings
    input wire [`IJ2_NBANK*`IJ2_CFG_W-1:0] cfg_frame,
    input wire glb_enable,

    // sensor stream
    input wire in_valid,
    output wire in_ready,
    input wire [`IJ2_PIX_W-1:0] in_data,
    input wire in_sof,
    input wire in_eol,

    // frame bank handshake
    output wire sof_req,
    input wire sof_grant,
    input wire sof_bank,
    input wire band_abort,
    input wire strel_valid,
    input wire [`IJ2_STAGE_BUF_W-1:0] strel_buf,

    // packed beats
    output wire beat_valid,
    input wire beat_room,
    output wire [`IJ2_DATA_W-1:0] beat_data,
    output wire [`IJ2_GROUP_W-1:0] beat_group,
    output wire beat_row_end,

    // tile row start
    output wire row_valid,
    output wire [`IJ2_STAGE_BUF_W-1:0] row_buf,
    output wire [`IJ2_ROW_BEATS_W-1:0] row_beats,
    output wire row_bank,
    output wire [`IJ2_TILE_TXY_W-1:0] row_ty,
    output wire [`IJ2_ROWMSG_LINES_W-1:0] row_lines,
    output wire row_last,
    output wire [`IJ2_TCODE_W-1:0] row_tcode,

    // events
    output wire ev_valid,
    input wire ev_ready,
    output wire [`IJ2_EV_W-1:0] ev_data,
    output wire vote_err
);

  `include "ij2_defs.vh"

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_GRANT = 2'd1;
  localparam [1:0] ST_FRAME = 2'd2;
  localparam [1:0] ST_DROP = 2'd3;

  localparam [IJ2_PIX_W-1:0] MID_SCALE = 16'd0;

  wire [1:0] state_q;
  reg [1:0] state_d;
  wire held_q;
  reg held_d;
  wire held_first_q;
  reg held_first_d;
  wire [IJ2_SAMPLE_BITS-1:0] held_data_q;
  reg [IJ2_SAMPLE_BITS-1:0] held_data_d;
  wire held_eol_q;
  reg held_eol_d;
  wire pad_line_q;
  reg pad_line_d;
  wire pad_frame_q;
  reg pad_frame_d;
  wire excess_q;
  reg excess_d;
  wire no_sof_logged_q;
  reg no_sof_logged_d;

  // frame geometry
  wire bank_q;
  reg bank_d;
  // Hold the last column, line and row index rather than the sizes, so that the end tests behind
  // the sample handshake are plain compares with no subtraction.
  wire [14:0] width_last_q;
  reg [14:0] width_last_d;
  wire [14:0] height_q;
  reg [14:0] height_d;
  wire [14:0] height_last_q;
  reg [14:0] height_last_d;
  wire [1:0] tcode_q;
  reg [1:0] tcode_d;
  wire [11:0] bpl_q;
  reg [11:0] bpl_d;

  // position
  wire [14:0] x_q;
  reg [14:0] x_d;
  wire [14:0] y_q;
  reg [14:0] y_d;
  wire [11:0] line_in_row_q;
  reg [11:0] line_in_row_d;
  wire [11:0] lines_last_q;
  reg [11:0] lines_last_d;
  wire [14:0] next_first_q;
  reg [14:0] next_first_d;
  wire row_open_q;
  reg row_open_d;
  wire row_last_q;
  reg row_last_d;

  // next tile row, claimed while the current one is written
  wire claim_q;
  reg claim_d;
  wire ahead_q;
  reg ahead_d;
  wire [5:0] claim_ty_q;
  reg [5:0] claim_ty_d;
  wire [14:0] ann_first_q;
  reg [14:0] ann_first_d;
  wire [11:0] ann_lines_q;
  reg [11:0] ann_lines_d;
  wire ann_last_q;
  reg ann_last_d;
  wire [5:0] ann_ty_q;
  reg [5:0] ann_ty_d;

  // staging buffers
  wire [1:0] cur_buf_q;
  reg [1:0] cur_buf_d;
  wire [IJ2_NSTAGE-1:0] busy_q;
  reg [IJ2_NSTAGE-1:0] busy_d;

  // packer
  reg [IJ2_DATA_W-1:0] pack_q;

  // event holding register
  reg ev_valid_q;
  reg [5:0] ev_code_q;
  reg [14:0] ev_line_q;
  reg ev_bank_q;

  wire [IJ2_CFG_W-1:0] grant_cfg_frame;
  wire [IJ2_NBAND-1:0] grant_banden;
  wire [11:0] tile_size;
  wire [1:0] next_buf;
  wire next_busy;
  wire [14:0] claim_first;
  wire [14:0] lines_left;
  wire [11:0] lines_next;
  wire claim_start;
  wire have_next;
  wire padding;
  wire accept_frame;
  wire accept_any;
  wire in_fire;
  wire src_valid;
  wire [IJ2_SAMPLE_BITS-1:0] src_data;
  wire src_eol;
  wire src_sof;
  wire use_held;
  wire do_sample;
  wire do_pad;
  wire [2:0] slot;
  wire [14:0] x_beat_end;
  wire col_end;
  wire line_done;
  wire row_done;
  wire frame_done;
  wire [14:0] x_after;
  wire [11:0] shifted;
  wire [IJ2_DATA_W-1:0] pad_mask;
  wire [IJ2_DATA_W-1:0] sample_word;
  wire [IJ2_DATA_W-1:0] sample_mask;
  wire [IJ2_DATA_W-1:0] pack_next;
  wire beat_end;
  wire early_sof;
  wire new_event;
  reg [5:0] new_code;
  wire live_q;

  // read the granted bank
  assign grant_cfg_frame = cfg_frame[sof_bank*IJ2_CFG_W+:IJ2_CFG_W];
  assign grant_banden = grant_cfg_frame[IJ2_CFG_BANDEN_LSB+:IJ2_NBAND];

  // drop input bits above the sample
  wire unused_in_msb = |in_data[IJ2_PIX_W-1:IJ2_SAMPLE_BITS];
  assign tile_size = 12'd256 << tcode_q;
  assign next_buf = (cur_buf_q == 2'd2) ? 2'd0 : cur_buf_q + 2'd1;
  assign next_busy = (cur_buf_q == 2'd2) ? busy_q[0] : (cur_buf_q == 2'd0) ? busy_q[1] : busy_q[2];
  // Claim the next row's buffer as soon as the current row is open, so
  // that a row boundary costs no input cycle when a buffer is free.
  assign claim_first = row_open_q ? next_first_q : y_q;
  assign lines_left = height_q - claim_first;
  assign lines_next = (lines_left > {3'd0, tile_size}) ? tile_size : lines_left[11:0];
  assign claim_start = (state_q == ST_FRAME) & ~claim_q & ~ahead_q & ~next_busy &
      (~row_open_q | ~row_last_q);
  assign have_next = ahead_q | claim_q;

  // hold the sensor off until the first edge after reset
  ij2_live u_live (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q)
  );

  // take a held SOF sample first, then the stream
  assign padding = pad_line_q | pad_frame_q;
  assign accept_frame = (state_q == ST_FRAME) & row_open_q & ~padding & ~held_q & beat_room;
  assign accept_any = ((state_q == ST_IDLE) | (state_q == ST_DROP)) & ~held_q;
  assign in_ready = live_q & (accept_frame | accept_any);
  assign in_fire = in_valid & in_ready;
  assign use_held = (state_q == ST_FRAME) & row_open_q & held_first_q & beat_room;
  assign src_valid = use_held | (in_fire & (state_q == ST_FRAME));
  assign src_data = use_held ? held_data_q : in_data[IJ2_SAMPLE_BITS-1:0];
  assign src_eol = use_held ? held_eol_q : in_eol;
  assign src_sof = ~use_held & in_sof;

  // decide the frame actions
  assign early_sof = src_valid & src_sof;
  assign do_sample = src_valid & ~src_sof & ~excess_q;
  assign do_pad = (state_q == ST_FRAME) & row_open_q & padding & ~held_first_q & beat_room;
  assign slot = x_q[2:0];
  assign x_beat_end = x_q | 15'd7;
  assign col_end = do_sample ? (x_q == width_last_q) : (x_beat_end >= width_last_q);
  assign line_done = (do_sample | do_pad) & col_end;
  assign row_done = line_done & (line_in_row_q == lines_last_q);
  assign frame_done = line_done & (y_q == height_last_q);
  assign x_after = do_sample ? x_q + 15'd1 : x_beat_end + 15'd1;
  assign beat_end = do_pad | (do_sample & ((slot == 3'd7) | col_end));

  // shift the level and assemble the beat
  assign shifted = src_data - IJ2_DC_OFFSET[11:0];
  assign sample_word = {8{{{4{shifted[11]}}, shifted}}};
  assign sample_mask = {{(IJ2_DATA_W - 16) {1'b0}}, 16'hFFFF} << {slot, 4'd0};
  assign pad_mask = {IJ2_DATA_W{1'b1}} << {slot, 4'd0};
  assign pack_next = do_pad ? ((pack_q & ~pad_mask) | ({8{MID_SCALE}} & pad_mask)) :
      ((pack_q & ~sample_mask) | (sample_word & sample_mask));

  assign beat_valid = beat_end;
  assign beat_data = pack_next;
  assign beat_group = (tcode_q == 2'd0) ? line_in_row_q[7:3] :
      (tcode_q == 2'd1) ? line_in_row_q[8:4] :
      (tcode_q == 2'd2) ? line_in_row_q[9:5] : line_in_row_q[10:6];
  assign beat_row_end = row_done;

  // The tail of a line's last beat is left as zeros, so reset clears it too.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_q <= {IJ2_DATA_W{1'b0}};
    end else if (do_sample | do_pad) begin
      pack_q <= beat_end ? {IJ2_DATA_W{1'b0}} : pack_next;
    end
  end

  reg row_valid_d;

  // advance the lane state
  always @(*) begin
    state_d = state_q;
    held_d = held_q;
    held_first_d = held_first_q;
    held_data_d = held_data_q;
    held_eol_d = held_eol_q;
    pad_line_d = pad_line_q;
    pad_frame_d = pad_frame_q;
    excess_d = excess_q;
    no_sof_logged_d = no_sof_logged_q;
    bank_d = bank_q;
    width_last_d = width_last_q;
    height_d = height_q;
    height_last_d = height_last_q;
    tcode_d = tcode_q;
    bpl_d = bpl_q;
    x_d = x_q;
    y_d = y_q;
    line_in_row_d = line_in_row_q;
    lines_last_d = lines_last_q;
    next_first_d = next_first_q;
    row_open_d = row_open_q;
    row_last_d = row_last_q;
    claim_d = claim_q;
    ahead_d = ahead_q;
    claim_ty_d = claim_ty_q;
    ann_first_d = ann_first_q;
    ann_lines_d = ann_lines_q;
    ann_last_d = ann_last_q;
    ann_ty_d = ann_ty_q;
    row_valid_d = row_valid;
    cur_buf_d = cur_buf_q;
    row_valid_d = 1'b0;
    case (state_q)
      ST_IDLE, ST_DROP: begin
        if (held_q) begin
          state_d = ST_GRANT;
        end else if (in_fire && in_sof && (glb_enable || state_q == ST_DROP)) begin
          held_d = 1'b1;
          held_data_d = in_data[IJ2_SAMPLE_BITS-1:0];
          held_eol_d = in_eol;
          excess_d = 1'b0;
          no_sof_logged_d = 1'b0;
          state_d = ST_GRANT;
        end else if (in_fire && excess_q && in_eol) begin
          excess_d = 1'b0;
        end else if (in_fire && state_q == ST_IDLE && !excess_q && glb_enable) begin
          no_sof_logged_d = 1'b1;
        end
      end

      ST_GRANT: begin
        if (sof_grant) begin
          bank_d = sof_bank;
          width_last_d = grant_cfg_frame[IJ2_CFG_WIDTH_LSB+:15] - 15'd1;
          height_d = grant_cfg_frame[IJ2_CFG_HEIGHT_LSB+:15];
          height_last_d = grant_cfg_frame[IJ2_CFG_HEIGHT_LSB+:15] - 15'd1;
          tcode_d = grant_cfg_frame[IJ2_CFG_TILE_LSB+:2];
          bpl_d = grant_cfg_frame[IJ2_CFG_WIDTH_LSB+3+:12] + {11'd0, |grant_cfg_frame[IJ2_CFG_WIDTH_LSB+:3]};
          x_d = 15'd0;
          y_d = 15'd0;
          row_open_d = 1'b0;
          claim_d = 1'b0;
          ahead_d = 1'b0;
          claim_ty_d = 6'd0;
          pad_line_d = 1'b0;
          pad_frame_d = 1'b0;
          if (grant_banden[band_id]) begin
            held_first_d = 1'b1;
            state_d = ST_FRAME;
          end else begin
            held_d  = 1'b0;
            state_d = ST_DROP;
          end
        end
      end

      default: begin
        // claim the next staging buffer, then announce the row
        if (claim_start) begin
          cur_buf_d = next_buf;
          ann_first_d = claim_first;
          ann_lines_d = lines_next;
          ann_last_d = (lines_left <= {3'd0, tile_size});
          ann_ty_d = claim_ty_q;
          claim_ty_d = claim_ty_q + 6'd1;
          claim_d = 1'b1;
        end
        if (claim_q) begin
          claim_d = 1'b0;
          row_valid_d = 1'b1;
          if (row_open_q && !row_done) begin
            ahead_d = 1'b1;
          end
        end
        if ((claim_q && !row_open_q) || (row_done && have_next)) begin
          row_open_d = 1'b1;
          ahead_d = 1'b0;
          line_in_row_d = 12'd0;
          lines_last_d = ann_lines_q - 12'd1;
          row_last_d = ann_last_q;
          next_first_d = ann_first_q + {3'd0, ann_lines_q};
        end

        if (use_held) begin
          held_d = 1'b0;
          held_first_d = 1'b0;
        end

        // SOF inside the frame: keep it and finish the frame
        if (early_sof) begin
          held_d = 1'b1;
          held_data_d = in_data[IJ2_SAMPLE_BITS-1:0];
          held_eol_d = in_eol;
          pad_frame_d = 1'b1;
          excess_d = 1'b0;
        end

        if (in_fire && excess_q && !in_sof && in_eol) begin
          excess_d = 1'b0;
        end

        // count columns and lines
        if (do_sample || do_pad) begin
          x_d = line_done ? 15'd0 : x_after;
        end
        if (do_sample && src_eol && !col_end) begin
          pad_line_d = 1'b1;
        end
        if (do_sample && col_end && !src_eol) begin
          excess_d = 1'b1;
        end
        if (line_done) begin
          pad_line_d = 1'b0;
          y_d = y_q + 15'd1;
          if (!row_done) begin
            line_in_row_d = line_in_row_q + 12'd1;
          end
          if (row_done && !have_next) begin
            row_open_d = 1'b0;
          end
          if (frame_done) begin
            pad_frame_d = 1'b0;
            state_d = ST_IDLE;
          end
        end

        // abort finishes the frame with mid-scale lines
        if (band_abort && !frame_done) begin
          pad_frame_d = 1'b1;
          excess_d = 1'b0;
        end
      end
    endcase
  end

  localparam LANE_STATE_W = IJ2_SAMPLE_BITS + 185;
  wire lane_state_err;

  ij2_vote_bit #(
      .WIDTH(LANE_STATE_W),
      .RESET_VALUE({
        ST_IDLE,
        1'b0,
        1'b0,
        {IJ2_SAMPLE_BITS{1'b0}},
        1'b0,
        1'b0,
        1'b0,
        1'b0,
        1'b0,
        1'b0,
        15'd0,
        15'd1,
        15'd0,
        2'd0,
        12'd1,
        15'd0,
        15'd0,
        12'd0,
        12'd0,
        15'd1,
        1'b0,
        1'b0,
        1'b0,
        1'b0,
        6'd0,
        15'd0,
        12'd1,
        1'b0,
        6'd0,
        1'b0,
        2'd2
      })
  ) u_lane_state (
      .clk(clk),
      .rst_n(rst_n),
      .d({
        state_d,
        held_d,
        held_first_d,
        held_data_d,
        held_eol_d,
        pad_line_d,
        pad_frame_d,
        excess_d,
        no_sof_logged_d,
        bank_d,
        width_last_d,
        height_d,
        height_last_d,
        tcode_d,
        bpl_d,
        x_d,
        y_d,
        line_in_row_d,
        lines_last_d,
        next_first_d,
        row_open_d,
        row_last_d,
        claim_d,
        ahead_d,
        claim_ty_d,
        ann_first_d,
        ann_lines_d,
        ann_last_d,
        ann_ty_d,
        row_valid_d,
        cur_buf_d
      }),
      .q({
        state_q,
        held_q,
        held_first_q,
        held_data_q,
        held_eol_q,
        pad_line_q,
        pad_frame_q,
        excess_q,
        no_sof_logged_q,
        bank_q,
        width_last_q,
        height_q,
        height_last_q,
        tcode_q,
        bpl_q,
        x_q,
        y_q,
        line_in_row_q,
        lines_last_q,
        next_first_q,
        row_open_q,
        row_last_q,
        claim_q,
        ahead_q,
        claim_ty_q,
        ann_first_q,
        ann_lines_q,
        ann_last_q,
        ann_ty_q,
        row_valid,
        cur_buf_q
      }),
      .err(lane_state_err)
  );

  // hold buffers until the DWT has read them
  always @(*) begin
    busy_d = busy_q;
    if (strel_valid) begin
      busy_d[strel_buf] = 1'b0;
    end
    if (claim_start) begin
      busy_d[next_buf] = 1'b1;
    end
  end

  localparam BUSY_W = IJ2_NSTAGE;
  wire busy_err;

  ij2_vote_bit #(
      .WIDTH(BUSY_W),
      .RESET_VALUE({{IJ2_NSTAGE{1'b0}}})
  ) u_busy (
      .clk(clk),
      .rst_n(rst_n),
      .d({busy_d}),
      .q({busy_q}),
      .err(busy_err)
  );

  assign row_buf = cur_buf_q;
  assign row_beats = ann_lines_q * bpl_q;
  assign row_bank = bank_q;
  assign row_ty = ann_ty_q;
  assign row_lines = ann_lines_q;
  assign row_last = ann_last_q;
  assign row_tcode = tcode_q;
  assign sof_req = (state_q == ST_GRANT);

  // The abort event waits until the holding register is free, so that a
  // line event of the sample taken in the abort cycle is logged first.
  reg abort_note_q;
  reg [14:0] abort_line_q;
  wire abort_take;
  wire ev_load;

  assign abort_take = (state_q == ST_FRAME) & band_abort & ~pad_frame_q & ~frame_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_note_q <= 1'b0;
      abort_line_q <= 15'd0;
    end else if (abort_take) begin
      abort_note_q <= 1'b1;
      abort_line_q <= line_done ? y_q + 15'd1 : y_q;
    end else if (abort_note_q && ev_load) begin
      abort_note_q <= 1'b0;
    end
  end

  // pick the line event
  always @* begin
    new_code = 6'd0;
    if (abort_note_q) begin
      new_code = IJ2_EVC_BAND_ABORT;
    end else if (early_sof && !pad_frame_q) begin
      new_code = IJ2_EVC_SOF_EARLY;
    end else if (do_sample && src_eol && !col_end) begin
      new_code = IJ2_EVC_LINE_SHORT;
    end else if (do_sample && col_end && !src_eol) begin
      new_code = IJ2_EVC_LINE_LONG;
    end else if (state_q == ST_IDLE && in_fire && !in_sof && !excess_q && glb_enable &&
                 !no_sof_logged_q) begin
      new_code = IJ2_EVC_NO_SOF;
    end
  end
  assign new_event = (new_code != 6'd0);
  assign ev_load   = new_event & (~ev_valid_q | ev_ready);

  // Events from one lane are at least a line apart except for one-sample
  // lines, so a second event that finds the register full is dropped and
  // counted.
  reg [15:0] ev_lost_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid_q <= 1'b0;
      ev_code_q  <= 6'd0;
      ev_line_q  <= 15'd0;
      ev_bank_q  <= 1'b0;
      ev_lost_q  <= 16'd0;
    end else begin
      if (ev_load) begin
        ev_valid_q <= 1'b1;
        ev_code_q  <= new_code;
        ev_line_q  <= abort_note_q ? abort_line_q : (new_code == IJ2_EVC_NO_SOF) ? 15'd0 : y_q;
        ev_bank_q  <= bank_q;
      end else if (ev_ready) begin
        ev_valid_q <= 1'b0;
      end
      if (new_event && !abort_note_q && !ev_load && ev_lost_q != 16'hFFFF) begin
        ev_lost_q <= ev_lost_q + 16'd1;
      end
    end
  end

  assign ev_valid = ev_valid_q;
  assign ev_data[IJ2_EV_CODE_LSB+:IJ2_EV_CODE_W] = ev_code_q;
  assign ev_data[IJ2_EV_BAND_LSB+:2] = band_id;
  assign ev_data[IJ2_EV_BAND_LSB-1:IJ2_EV_ENG_LSB+4] = {(IJ2_EV_BAND_LSB - IJ2_EV_ENG_LSB - 4) {1'b0}};
  assign ev_data[IJ2_EV_ENG_LSB+:4] = IJ2_EV_ENG_NONE;
  assign ev_data[IJ2_EV_BANK_LSB] = ev_bank_q;
  assign ev_data[IJ2_EV_DETAIL_LSB+:IJ2_EV_DETAIL_W] = {{(IJ2_EV_DETAIL_W - 15) {1'b0}}, ev_line_q};

  assign vote_err = lane_state_err | busy_err;

endmodule
