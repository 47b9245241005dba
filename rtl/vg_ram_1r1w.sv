// One-read one-write table with a two-cycle registered read.
// Small tables and simulation builds use a behavioral array. With RAM_MACRO set and the
// table above 4,096 bits, it tiles 128x64 register-file macros in depth and width, and a
// table of 32 bits or less packs a power-of-two number of entries per macro word through
// the bit write mask. A read in the same cycle as a write to the same entry returns the
// old contents; owning pipelines forward around that.
module vg_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    parameter bit RAM_MACRO = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

  localparam int unsigned MACRO_WORDS = 128;
  localparam int unsigned MACRO_BITS = 64;
  localparam bit USE_MACRO = RAM_MACRO && (DEPTH * WIDTH > 4096);

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_stage;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_stage <= mem[rd_addr_i];
      end
    end

    always_ff @(posedge clk_i) begin
      rd_data_o <= rd_stage;
    end

  end else begin : g_macro

    // Entries per macro word, a power of two so lanes split the address
    localparam int unsigned PACK_RAW = (WIDTH <= 32) ? (MACRO_BITS / WIDTH) : 1;
    localparam int unsigned PACK = (PACK_RAW >= 32) ? 32 :
                                   (PACK_RAW >= 16) ? 16 :
                                   (PACK_RAW >= 8) ? 8 :
                                   (PACK_RAW >= 4) ? 4 :
                                   (PACK_RAW >= 2) ? 2 : 1;
    localparam int unsigned LANE_W = (PACK > 1) ? $clog2(PACK) : 1;
    localparam int unsigned WORDS = (DEPTH + PACK - 1) / PACK;
    localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned STORE_W = (PACK > 1) ? MACRO_BITS : WIDTH;
    localparam int unsigned COLS = (STORE_W + MACRO_BITS - 1) / MACRO_BITS;
    localparam int unsigned PAD_W = COLS * MACRO_BITS;

    // Address split
    logic [ADDR_W+LANE_W-1:0] rd_addr_ext;
    logic [ADDR_W+LANE_W-1:0] wr_addr_ext;
    logic [LANE_W-1:0] rd_lane;
    logic [LANE_W-1:0] wr_lane;
    logic [6:0] rd_word;
    logic [6:0] wr_word;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;

    assign rd_addr_ext = {{LANE_W{1'b0}}, rd_addr_i};
    assign wr_addr_ext = {{LANE_W{1'b0}}, wr_addr_i};

    if (PACK > 1) begin : g_lane
      assign rd_lane = rd_addr_ext[LANE_W-1:0];
      assign wr_lane = wr_addr_ext[LANE_W-1:0];
    end else begin : g_no_lane
      assign rd_lane = '0;
      assign wr_lane = '0;
    end

    localparam int unsigned LSH = (PACK > 1) ? LANE_W : 0;
    assign rd_word = 7'(rd_addr_ext >> LSH);
    assign wr_word = 7'(wr_addr_ext >> LSH);
    assign rd_row  = ROW_W'(rd_addr_ext >> (LSH + 7));
    assign wr_row  = ROW_W'(wr_addr_ext >> (LSH + 7));

    // Write data and mask placed in the lane
    logic [PAD_W-1:0] wr_word_data;
    logic [PAD_W-1:0] wr_word_mask;

    if (PACK > 1) begin : g_pack_wr
      localparam int unsigned SLOT_W = MACRO_BITS / PACK;
      always_comb begin
        wr_word_data = '0;
        wr_word_mask = '0;
        wr_word_data[wr_lane*SLOT_W+:SLOT_W] = SLOT_W'(wr_data_i);
        wr_word_mask[wr_lane*SLOT_W+:SLOT_W] = {SLOT_W{1'b1}};
      end
    end else begin : g_wide_wr
      assign wr_word_data = PAD_W'(wr_data_i);
      assign wr_word_mask = {PAD_W{1'b1}};
    end

    // Macro array
    logic [PAD_W-1:0] row_data[ROWS];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (rd_en_i && (rd_row == ROW_W'(row))),
            .raddr_in (rd_word),
            .rdata_out(row_data[row][col*MACRO_BITS+:MACRO_BITS]),
            .wclk     (clk_i),
            .wen_in   (wr_en_i && (wr_row == ROW_W'(row))),
            .waddr_in (wr_word),
            .wdata_in (wr_word_data[col*MACRO_BITS+:MACRO_BITS]),
            .wmask_in (wr_word_mask[col*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // Row and lane select after the macro read
    logic [ ROW_W-1:0] rd_row_q;
    logic [LANE_W-1:0] rd_lane_q;

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q  <= rd_row;
        rd_lane_q <= rd_lane;
      end
    end

    logic [PAD_W-1:0] sel_word;
    logic [WIDTH-1:0] sel_entry;

    // Row select by compare, so a row count below 2^ROW_W never indexes past the array
    always_comb begin
      sel_word = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (rd_row_q == ROW_W'(row)) begin
          sel_word = row_data[row];
        end
      end
    end

    if (PACK > 1) begin : g_pack_rd
      localparam int unsigned SLOT_W = MACRO_BITS / PACK;
      assign sel_entry = WIDTH'(sel_word[rd_lane_q*SLOT_W+:SLOT_W]);
    end else begin : g_wide_rd
      assign sel_entry = sel_word[WIDTH-1:0];
    end

    always_ff @(posedge clk_i) begin
      rd_data_o <= sel_entry;
    end

  end

  // Checks
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("vg_ram_1r1w: DEPTH must be at least 2");
  end

  property p_rd_addr_range;
    @(posedge clk_i) rd_en_i |-> (rd_addr_i < ADDR_W'(DEPTH - 1) || rd_addr_i == ADDR_W'(DEPTH - 1));
  endproperty
  assert property (p_rd_addr_range)
  else $error("vg_ram_1r1w: read address out of range");

  property p_wr_addr_range;
    @(posedge clk_i) wr_en_i |-> (wr_addr_i < ADDR_W'(DEPTH - 1) || wr_addr_i == ADDR_W'(DEPTH - 1));
  endproperty
  assert property (p_wr_addr_range)
  else $error("vg_ram_1r1w: write address out of range");
`endif

endmodule
