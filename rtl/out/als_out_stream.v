module als_out_stream (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [11:0] now_i,
    input  wire        beat_vld_i,
    input  wire [13:0] beat_i,
    input  wire        beat_first_i,
    input  wire [11:0] beat_due_i,
    input  wire        beat_spill_i,
    output wire        tvalid_o,
    output wire [15:0] tdata_o,
    output wire [ 1:0] tkeep_o,
    output wire        tlast_o,
    input  wire        tready_i,
    output wire        late_o,
    output wire        drop_o,
    output wire        enddrop_o,
    output wire        busy_o
);

  `include "als_defs.vh"

  localparam integer LW = ALS_OUT_LLR_W;
  localparam integer BEAT_W = 2 * LW + 2;
  localparam integer BEAT_KEEP = 2 * LW;
  localparam integer BEAT_LAST = 2 * LW + 1;
  localparam integer DW = ALS_STAMP_W;
  localparam integer AW = $clog2(ALS_OUT_BUF_DEPTH);
  localparam integer PW = AW + 1;

  // a beat released in cycle t is on the port in t + RELEASE_LEAD, and a beat
  // written in cycle t reaches the port in t + WRITE_LEAD at the earliest
  localparam [DW-1:0] RELEASE_LEAD = 3;
  localparam [DW-1:0] WRITE_LEAD = 5;

  reg [PW-1:0] wr_ptr_q;
  reg [PW-1:0] due_ptr_q;
  reg [PW-1:0] rd_ptr_q;
  reg hold_vld_q;
  reg [BEAT_W-1:0] hold_beat_q;
  reg [DW-1:0] hold_due_q;
  reg hold_late_q;
  reg hold_passed_q;
  reg skip_q;
  reg scan_vld_q;
  reg head_vld_q;
  reg tvalid_q;
  reg [15:0] tdata_q;
  reg [1:0] tkeep_q;
  reg tlast_q;
  reg late_q;
  reg drop_q;
  reg enddrop_q;

  wire [PW-1:0] fill = wr_ptr_q - rd_ptr_q;
  wire full = fill[AW];

  // overflow rule
  wire hold_wr = hold_vld_q && !full;
  wire take = beat_vld_i && !hold_vld_q && !(skip_q && !beat_first_i);
  wire accept = take && !full;
  wire to_hold = take && full && beat_i[BEAT_LAST];
  wire drop = beat_vld_i && !accept && !to_hold;
  wire enddrop = beat_vld_i && hold_vld_q && beat_i[BEAT_LAST];

  // A held beat can wait through a sink stall of any length, so a passed due time
  // is kept sticky and such a beat is stored with the current count as its due
  // time. Only a beat that came from pass 2 too late for its due time is late.
  wire [DW-1:0] hold_slack = hold_due_q - (now_i + WRITE_LEAD);
  wire hold_passed = hold_passed_q || hold_slack[DW-1];
  wire [DW-1:0] beat_slack = beat_due_i - (now_i + WRITE_LEAD);

  // A beat from the spill register is written a cycle after its later bit left
  // pass 2, so the late test gives that cycle back. Its departure needs no such
  // care, because the later bit of the beat before it left in the same cycle.
  wire [DW-1:0] beat_margin = beat_slack + {{(DW - 1) {1'b0}}, beat_spill_i};

  wire wr_en = hold_wr || accept;
  wire [BEAT_W-1:0] wr_beat = hold_vld_q ? hold_beat_q : beat_i;
  wire [DW-1:0] wr_due = hold_vld_q ? hold_due_q : beat_due_i;
  wire wr_passed = hold_vld_q ? hold_passed : beat_slack[DW-1];
  wire [DW-1:0] wr_due_stored = wr_passed ? now_i : wr_due;
  wire late = wr_en && (hold_vld_q ? hold_late_q : beat_margin[DW-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_vld_q <= 1'b0;
      hold_beat_q <= {BEAT_W{1'b0}};
      hold_due_q <= {DW{1'b0}};
      hold_late_q <= 1'b0;
      hold_passed_q <= 1'b0;
      skip_q <= 1'b0;
    end else begin
      hold_vld_q  <= to_hold || (hold_vld_q && full);
      hold_late_q <= to_hold ? beat_margin[DW-1] : hold_late_q;
      if (to_hold) begin
        hold_beat_q <= beat_i;
        hold_due_q  <= beat_due_i;
      end
      hold_passed_q <= hold_vld_q && full && hold_passed;
      if (hold_wr) begin
        skip_q <= 1'b1;
      end else if (beat_vld_i && !hold_vld_q && beat_first_i) begin
        skip_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
      drop_q <= 1'b0;
      enddrop_q <= 1'b0;
    end else begin
      late_q <= late;
      drop_q <= drop;
      enddrop_q <= enddrop;
    end
  end

  // due scan
  // Entries are released in order as they fall due, and a released beat stays
  // released through any sink stall, so a beat that waited longer than half the
  // stamp range is never taken for an early one.
  // The entries at the scan pointer and after it are both read, and the release
  // picks one of the two words instead of steering the read address.
  wire [DW-1:0] due_stay;
  wire [DW-1:0] due_next;
  reg released_q;
  wire [DW-1:0] scan_due = released_q ? due_next : due_stay;
  wire [DW-1:0] scan_wait = (now_i + RELEASE_LEAD) - scan_due;
  wire release_due = scan_vld_q && !scan_wait[DW-1];
  wire [PW-1:0] due_ptr_inc = due_ptr_q + 1'b1;
  wire [PW-1:0] due_ptr_d = release_due ? due_ptr_inc : due_ptr_q;
  wire scan_vld_d = release_due ? (due_ptr_inc != wr_ptr_q) : (due_ptr_q != wr_ptr_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_ptr_q  <= {PW{1'b0}};
      scan_vld_q <= 1'b0;
      released_q <= 1'b0;
    end else begin
      due_ptr_q  <= due_ptr_d;
      scan_vld_q <= scan_vld_d;
      released_q <= release_due;
    end
  end

  // head read and port register
  wire head_load = head_vld_q && (!tvalid_q || tready_i);
  wire head_read = (rd_ptr_q != due_ptr_q) && (!head_vld_q || head_load);
  wire [BEAT_W-1:0] head_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= {PW{1'b0}};
      rd_ptr_q   <= {PW{1'b0}};
      head_vld_q <= 1'b0;
    end else begin
      wr_ptr_q   <= wr_ptr_q + {{(PW - 1) {1'b0}}, wr_en};
      rd_ptr_q   <= rd_ptr_q + {{(PW - 1) {1'b0}}, head_read};
      head_vld_q <= head_read || (head_vld_q && !head_load);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
      tdata_q  <= 16'd0;
      tkeep_q  <= 2'b00;
      tlast_q  <= 1'b0;
    end else begin
      tvalid_q <= head_load || (tvalid_q && !tready_i);
      if (head_load) begin
        tdata_q <= {2'b00, head_beat[LW+:LW], 2'b00, head_beat[0+:LW]};
        tkeep_q <= {head_beat[BEAT_KEEP], 1'b1};
        tlast_q <= head_beat[BEAT_LAST];
      end
    end
  end

  // beat and due stores
  als_ram_1r1w #(
      .WIDTH (BEAT_W),
      .DEPTH (ALS_OUT_BUF_DEPTH),
      .ADDR_W(AW)
  ) u_beat_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr_q[AW-1:0]),
      .wr_data(wr_beat),
      .rd_en  (head_read),
      .rd_addr(rd_ptr_q[AW-1:0]),
      .rd_data(head_beat)
  );

  als_ram_2r1w #(
      .WIDTH (DW),
      .DEPTH (ALS_OUT_BUF_DEPTH),
      .ADDR_W(AW)
  ) u_due_ram (
      .clk     (clk),
      .wr_en   (wr_en),
      .wr_addr (wr_ptr_q[AW-1:0]),
      .wr_data (wr_due_stored),
      .rd0_en  (1'b1),
      .rd0_addr(due_ptr_q[AW-1:0]),
      .rd0_data(due_stay),
      .rd1_en  (1'b1),
      .rd1_addr(due_ptr_inc[AW-1:0]),
      .rd1_data(due_next)
  );

  assign tvalid_o = tvalid_q;
  assign tdata_o = tdata_q;
  assign tkeep_o = tkeep_q;
  assign tlast_o = tlast_q;
  assign late_o = late_q;
  assign drop_o = drop_q;
  assign enddrop_o = enddrop_q;
  assign busy_o = hold_vld_q || (fill != {PW{1'b0}}) || head_vld_q || tvalid_q;

endmodule
