module grl_stats_tb;
  import grl_pkg::*;

  parameter int unsigned STREAMS = 1;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic hif_stats_reg_valid;
  logic hif_stats_reg_write;
  logic [APB_ADDR_W-1:0] hif_stats_reg_addr;
  logic [APB_DATA_W-1:0] hif_stats_reg_wdata;
  logic stats_hif_reg_ready;
  logic [APB_DATA_W-1:0] stats_hif_reg_rdata;
  logic stats_hif_reg_error;
  logic seq_stats_cpl_valid;
  cpl_req_t seq_stats_cpl;
  logic disp_stats_decode_valid;
  decode_res_t disp_stats_decode;
  logic disp_stats_check_valid;
  check_res_t disp_stats_check;
  logic [STREAMS-1:0] seq_stats_sense_valid;
  sense_req_t [STREAMS-1:0] seq_stats_sense;
  logic [STREAMS-1:0] comb_stats_done_valid;
  sense_done_t [STREAMS-1:0] comb_stats_done;

  grl_stats #(
      .STREAMS(STREAMS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .hif_stats_reg_valid    (hif_stats_reg_valid),
      .hif_stats_reg_write    (hif_stats_reg_write),
      .hif_stats_reg_addr     (hif_stats_reg_addr),
      .hif_stats_reg_wdata    (hif_stats_reg_wdata),
      .stats_hif_reg_ready    (stats_hif_reg_ready),
      .stats_hif_reg_rdata    (stats_hif_reg_rdata),
      .stats_hif_reg_error    (stats_hif_reg_error),
      .seq_stats_cpl_valid    (seq_stats_cpl_valid),
      .seq_stats_cpl          (seq_stats_cpl),
      .disp_stats_decode_valid(disp_stats_decode_valid),
      .disp_stats_decode      (disp_stats_decode),
      .disp_stats_check_valid (disp_stats_check_valid),
      .disp_stats_check       (disp_stats_check),
      .seq_stats_sense_valid  (seq_stats_sense_valid),
      .seq_stats_sense        (seq_stats_sense),
      .comb_stats_done_valid  (comb_stats_done_valid),
      .comb_stats_done        (comb_stats_done)
  );

  int errors = 0;
  int reads = 0;
  longint cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("FAIL test-stats: watchdog at cycle %0d", cycles);
      $fatal(1);
    end
  end

  task automatic idle_inputs();
    hif_stats_reg_valid <= 1'b0;
    seq_stats_cpl_valid <= 1'b0;
    disp_stats_decode_valid <= 1'b0;
    disp_stats_check_valid <= 1'b0;
    seq_stats_sense_valid <= '0;
    comb_stats_done_valid <= '0;
    seq_stats_cpl <= cpl_req_t'($urandom);
    disp_stats_decode <= decode_res_t'({$urandom, $urandom});
    disp_stats_check <= check_res_t'({$urandom, $urandom});
  endtask

  task automatic completion(int status, int senses, int corrected);
    cpl_req_t cpl;
    cpl = cpl_req_t'({$urandom, $urandom, $urandom});
    cpl.status = status_e'(status);
    cpl.senses = 8'(senses);
    cpl.corrected = CORRECTED_W'(corrected);
    seq_stats_cpl_valid <= 1'b1;
    seq_stats_cpl <= cpl;
  endtask

  task automatic decode(int is_soft, int discarded, int initial_weight, int iterations);
    decode_res_t result;
    result = decode_res_t'({$urandom, $urandom});
    result.is_soft = 1'(is_soft);
    result.discarded = 1'(discarded);
    result.initial_weight = SYN_WEIGHT_W'(initial_weight);
    result.iterations = ITER_W'(iterations);
    disp_stats_decode_valid <= 1'b1;
    disp_stats_decode <= result;
  endtask

  task automatic check(int passed);
    check_res_t result;
    result = check_res_t'({$urandom, $urandom});
    result.pass = 1'(passed);
    disp_stats_check_valid <= 1'b1;
    disp_stats_check <= result;
  endtask

  task automatic register(bit write, int addr, int data, int expect_data, int expect_error);
    hif_stats_reg_valid <= 1'b1;
    hif_stats_reg_write <= write;
    hif_stats_reg_addr  <= APB_ADDR_W'(addr);
    hif_stats_reg_wdata <= data;
    do @(posedge clk); while (!stats_hif_reg_ready);
    if (stats_hif_reg_error != 1'(expect_error)) begin
      errors++;
      $display("ERROR %s 0x%03x: error %0d, model %0d", write ? "write" : "read", addr,
               stats_hif_reg_error, expect_error);
    end
    if (!write && stats_hif_reg_rdata != expect_data) begin
      errors++;
      $display("ERROR read 0x%03x: 0x%08x, model 0x%08x", addr, stats_hif_reg_rdata, expect_data);
    end
    reads++;
    hif_stats_reg_valid <= 1'b0;
  endtask

  initial begin
    string path;
    int file;
    string op;
    int a[12];
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    idle_inputs();
    hif_stats_reg_write <= 1'b0;
    hif_stats_reg_addr <= '0;
    hif_stats_reg_wdata <= '0;
    seq_stats_sense <= '0;
    comb_stats_done <= '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    while ($fscanf(
        file, "%s", op
    ) == 1) begin
      idle_inputs();
      unique case (op)
        "C": begin
          void'($fscanf(file, "%d %d %d", a[0], a[1], a[2]));
          completion(a[0], a[1], a[2]);
          @(posedge clk);
        end
        "D": begin
          void'($fscanf(file, "%d %d %d %d", a[0], a[1], a[2], a[3]));
          decode(a[0], a[1], a[2], a[3]);
          @(posedge clk);
        end
        "K": begin
          void'($fscanf(file, "%d", a[0]));
          check(a[0]);
          @(posedge clk);
        end
        "B": begin
          void'($fscanf(
              file, "%d %d %d %d %d %d %d %d", a[0], a[1], a[2], a[3], a[4], a[5], a[6], a[7]
          ));
          completion(a[0], a[1], a[2]);
          decode(a[3], a[4], a[5], a[6]);
          check(a[7]);
          @(posedge clk);
        end
        "Q": begin
          sense_req_t request_item;
          void'($fscanf(file, "%d %d %d %d %d %d", a[0], a[1], a[2], a[3], a[4], a[5]));
          request_item = sense_req_t'({$urandom, $urandom, $urandom, $urandom});
          request_item.is_soft = 1'(a[1]);
          request_item.req.page_type = PAGE_TYPE_W'(a[2]);
          request_item.req.voffset = VOFFSET_W'(a[3]);
          request_item.req.position = SENSE_POS_W'(a[4]);
          request_item.req.group_size = SENSE_POS_W'(a[5]);
          seq_stats_sense_valid[a[0]] <= 1'b1;
          seq_stats_sense[a[0]] <= request_item;
          @(posedge clk);
        end
        "E": begin
          sense_done_t end_item;
          void'($fscanf(file, "%d %d %d", a[0], a[1], a[2]));
          end_item = sense_done_t'({$urandom, $urandom});
          end_item.group_last = 1'(a[1]);
          end_item.error = 1'(a[2]);
          for (int r = 0; r < REGIONS; r++) begin
            int count;
            void'($fscanf(file, "%d", count));
            end_item.regions[r] = REGION_COUNT_W'(count);
          end
          comb_stats_done_valid[a[0]] <= 1'b1;
          comb_stats_done[a[0]] <= end_item;
          @(posedge clk);
        end
        "S": begin
          void'($fscanf(file, "%d %d", a[0], a[1]));
          for (int k = 0; k < a[0]; k++) begin
            completion(0, 31, a[1]);
            @(posedge clk);
          end
        end
        "W": begin
          void'($fscanf(file, "%h %h %d", a[0], a[1], a[2]));
          register(1'b1, a[0], a[1], 0, a[2]);
        end
        "G": begin
          void'($fscanf(file, "%h %h %d", a[0], a[1], a[2]));
          register(1'b0, a[0], 0, a[1], a[2]);
        end
        "I": begin
          void'($fscanf(file, "%d", a[0]));
          repeat (a[0]) @(posedge clk);
        end
        "X": break;
        default: $fatal(1, "unknown vector op %s", op);
      endcase
    end
    idle_inputs();
    repeat (5) @(posedge clk);
    if (reads < 1000) begin
      errors++;
      $display("ERROR only %0d register accesses", reads);
    end
    if (errors != 0) begin
      $display("FAIL test-stats: %0d errors in %0d register accesses", errors, reads);
      $fatal(1);
    end
    $display("%0d register accesses compared with the model over %0d cycles", reads, cycles);
    $display("PASS");
    $finish;
  end

endmodule
