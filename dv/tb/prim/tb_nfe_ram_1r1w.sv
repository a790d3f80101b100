module tb_nfe_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    parameter bit          MACRO = 1'b0
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned HOT_ROWS = 4;
  localparam int unsigned PHASE = 500;
  localparam int unsigned MAX_REPORTS = 20;

  logic clk;
  logic re;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic we;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] wmask;

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] written[DEPTH];
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] expected_known;
  logic [WIDTH-1:0] seen;
  logic [ADDR_W-1:0] read_row;
  logic [ADDR_W-1:0] hot[HOT_ROWS];
  logic [ADDR_W-1:0] sweep;
  logic [ADDR_W-1:0] last_waddr;
  logic last_we;
  logic read_done;
  bit row_checked[DEPTH];
  int unsigned seed;
  int cycles;
  int errors;
  int reads;
  int writes;
  int collisions;
  int back_to_back;
  int holds;
  int holds_over_write;
  int masks_ones;
  int masks_zeros;
  int masks_single;
  int rows_checked;
  string counts;

  nfe_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO(MACRO)
  ) u_dut (
      .clk_i  (clk),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(wmask)
  );

  always #5 clk = !clk;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk;
    chunk = '0;
    for (int k = 0; k < WIDTH; k++) begin
      if (k % 32 == 0) chunk = $urandom();
      word[k] = chunk[k%32];
    end
    return word;
  endfunction

  function automatic logic [WIDTH-1:0] random_mask();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 30) return '1;
    if (pick < 40) return '0;
    if (pick < 60) return WIDTH'(1) << $urandom_range(0, WIDTH - 1);
    if (pick < 70) return random_word() & random_word();
    return random_word();
  endfunction

  function automatic logic [ADDR_W-1:0] random_row();
    return ADDR_W'($urandom_range(0, DEPTH - 1));
  endfunction

  task automatic fail(int cycle, string what);
    if (errors < MAX_REPORTS) begin
      $display("FAIL tb_nfe_ram_1r1w depth=%0d width=%0d macro=%0d seed=%0d cycle=%0d %s", DEPTH,
               WIDTH, MACRO, seed, cycle, what);
    end
    errors++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    void'($urandom(seed));
    clk = 0;
    re = 0;
    raddr = '0;
    we = 0;
    waddr = '0;
    wdata = '0;
    wmask = '0;
    for (int row = 0; row < DEPTH; row++) begin
      model[row]   = '0;
      written[row] = '0;
    end
    expected = '0;
    expected_known = '0;
    seen = '0;
    read_row = '0;
    sweep = '0;
    last_waddr = '0;
    last_we = 0;
    read_done = 0;
    for (int k = 0; k < HOT_ROWS; k++) hot[k] = random_row();
    repeat (3) @(posedge clk);
    #1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      int mode;

      // random rows, a few hot rows, and a read sweep over every row
      mode = (cycle / PHASE) % 3;
      if (cycle % PHASE == 0 && mode == 1) begin
        for (int k = 0; k < HOT_ROWS; k++) hot[k] = random_row();
      end
      re = ($urandom_range(0, 99) < ((mode == 2) ? 80 : 60));
      we = ($urandom_range(0, 99) < ((mode == 1) ? 70 : 60));
      wdata = random_word();
      wmask = random_mask();
      case (mode)
        0: begin
          raddr = random_row();
          waddr = random_row();
          if ($urandom_range(0, 9) == 0) waddr = raddr;
        end
        1: begin
          raddr = hot[$urandom_range(0, HOT_ROWS-1)];
          waddr = hot[$urandom_range(0, HOT_ROWS-1)];
          if (!re && $urandom_range(0, 1) == 0) waddr = read_row;
        end
        default: begin
          raddr = sweep;
          if (re) sweep = (int'(sweep) == DEPTH - 1) ? '0 : sweep + 1'b1;
          waddr = ($urandom_range(0, 3) == 0) ? raddr : random_row();
        end
      endcase

      // rdata may not follow the inputs between edges
      #1;
      if (read_done && rdata !== seen) begin
        fail(cycle, $sformatf(
             "rdata changed from %h to %h between edges (row %0d last read)", seen, rdata, read_row
             ));
      end

      @(posedge clk);

      // the model reads before it writes
      if (re) begin
        read_row = raddr;
        expected = model[raddr];
        expected_known = written[raddr];
        reads++;
        if (we && waddr == raddr && ((model[raddr] ^ wdata) & wmask & written[raddr]) != '0) begin
          collisions++;
        end
      end else if (read_done) begin
        holds++;
        if (we && waddr == read_row && (wmask & written[read_row]) != '0) holds_over_write++;
      end
      if (we) begin
        model[waddr] = (model[waddr] & ~wmask) | (wdata & wmask);
        written[waddr] |= wmask;
        writes++;
        if (last_we && last_waddr == waddr) back_to_back++;
        if (wmask == '1) masks_ones++;
        else if (wmask == '0) masks_zeros++;
        else if ($onehot(wmask)) masks_single++;
      end
      last_we = we;
      last_waddr = waddr;

      #1;
      if (re) begin
        if ((rdata & expected_known) !== (expected & expected_known)) begin
          fail(cycle, $sformatf(
               "row %0d read %h, expected %h in bits %h", read_row, rdata, expected, expected_known
               ));
        end
        if (expected_known != '0 && !row_checked[read_row]) begin
          row_checked[read_row] = 1;
          rows_checked++;
        end
        read_done = 1;
      end else if (read_done && rdata !== seen) begin
        fail(cycle, $sformatf(
             "rdata changed from %h to %h with re low (row %0d last read)", seen, rdata, read_row));
      end
      seen = rdata;
    end

    if (rows_checked != DEPTH) begin
      fail(cycles, $sformatf("%0d of %0d rows read after a write", rows_checked, DEPTH));
    end
    if (collisions == 0 || back_to_back == 0 || holds_over_write == 0 || masks_ones == 0 ||
        masks_zeros == 0 || masks_single == 0) begin
      fail(cycles, $sformatf(
           "cases missing: collisions=%0d back_to_back=%0d holds_over_write=%0d masks=%0d/%0d/%0d",
           collisions,
           back_to_back,
           holds_over_write,
           masks_ones,
           masks_zeros,
           masks_single
           ));
    end
    if (errors == 0) begin
      counts = $sformatf(
          "collisions=%0d back_to_back=%0d holds=%0d holds_over_write=%0d",
          collisions,
          back_to_back,
          holds,
          holds_over_write
      );
      $display(
          "PASS tb_nfe_ram_1r1w depth=%0d width=%0d macro=%0d seed=%0d reads=%0d writes=%0d %s",
          DEPTH, WIDTH, MACRO, seed, reads, writes, counts);
    end else begin
      $display("FAIL tb_nfe_ram_1r1w depth=%0d width=%0d macro=%0d seed=%0d errors=%0d", DEPTH,
               WIDTH, MACRO, seed, errors);
    end
    $finish;
  end

endmodule
