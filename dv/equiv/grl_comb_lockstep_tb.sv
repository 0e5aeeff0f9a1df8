// this release's combiner beside release 1.0's, the same inputs every cycle and every output compared
module grl_comb_lockstep_tb
  import grl_pkg::*;
#(
    // the enterprise combiner also takes 7-sense groups
    parameter bit WIDEST = 1'b0
);

  localparam int unsigned CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // shared stimulus
  logic sense_valid = 1'b0;
  logic [TAG_W-1:0] sense_tag;
  logic [PAGE_TYPE_W-1:0] sense_page_type;
  logic [WL_GROUP_W-1:0] sense_wl_group;
  logic [VOFFSET_W-1:0] sense_voffset;
  logic [3:0] sense_position;
  logic [3:0] sense_group_size;
  logic [PAGE_BEAT_W-1:0] sense_beats;
  logic [PAGE_ADDR_W-1:0] sense_page_addr;
  code_ref_t sense_code;
  geom_t sense_geom;
  logic sense_is_soft;

  llr_table_t [PAGE_TYPES-1:0][LLR_SENSE_SETS-1:0][WL_GROUPS-1:0] llr_tables;
  logic [NAND_TIMEOUT_W-1:0] timeout = 24'd40;
  logic fault_clear = 1'b0;
  logic req_ready = 1'b0;
  logic data_valid = 1'b0;
  nand_data_t data;
  logic col_ready = 1'b0;

  // this release, client build
  sense_req_t new_sense;
  logic new_sense_ready;
  logic new_done_valid;
  sense_done_t new_done;
  logic new_fault;
  logic new_cutting;
  logic new_req_valid;
  nand_req_t new_req;
  logic new_data_ready;
  logic new_col_valid;
  comb_col_t new_col;

  // release 1.0
  old_pkg::sense_req_t old_sense;
  logic old_sense_ready;
  logic old_done_valid;
  old_pkg::sense_done_t old_done;
  logic old_fault;
  logic old_cutting;
  logic old_req_valid;
  old_pkg::nand_req_t old_req;
  logic old_data_ready;
  logic old_col_valid;
  old_pkg::comb_col_t old_col;

  always_comb begin
    new_sense = '0;
    new_sense.req.tag = sense_tag;
    new_sense.req.page_addr = sense_page_addr;
    new_sense.req.page_type = sense_page_type;
    new_sense.req.wl_group = sense_wl_group;
    new_sense.req.voffset = sense_voffset;
    new_sense.req.position = sense_position;
    new_sense.req.group_size = sense_group_size;
    new_sense.req.beats = sense_beats;
    new_sense.code = sense_code;
    new_sense.geom = sense_geom;
    new_sense.is_soft = sense_is_soft;

    old_sense = '0;
    old_sense.req.tag = sense_tag;
    old_sense.req.page_addr = sense_page_addr;
    old_sense.req.page_type = sense_page_type;
    old_sense.req.wl_group = sense_wl_group;
    old_sense.req.voffset = sense_voffset;
    old_sense.req.position = sense_position[2:0];
    old_sense.req.group_size = sense_group_size[2:0];
    old_sense.req.beats = sense_beats;
    old_sense.code = sense_code;
    old_sense.geom = sense_geom;
    old_sense.is_soft = sense_is_soft;
  end

  grl_comb #(
      .WIDEST(WIDEST)
  ) u_new (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_comb_sense_valid(sense_valid),
      .seq_comb_sense      (new_sense),
      .comb_seq_sense_ready(new_sense_ready),
      .comb_seq_done_valid (new_done_valid),
      .comb_seq_done       (new_done),
      .hif_comb_llr        (llr_tables),
      .hif_comb_llr_widest ('0),
      .hif_comb_timeout    (timeout),
      .hif_comb_fault_clear(fault_clear),
      .comb_seq_fault      (new_fault),
      .comb_seq_cutting    (new_cutting),
      .nand_req_valid      (new_req_valid),
      .nand_req_ready      (req_ready),
      .nand_req            (new_req),
      .nand_data_valid     (data_valid),
      .nand_data_ready     (new_data_ready),
      .nand_data           (data),
      .comb_disp_col_valid (new_col_valid),
      .comb_disp_col       (new_col),
      .disp_comb_col_ready (col_ready)
  );

  old_comb u_old (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_comb_sense_valid(sense_valid),
      .seq_comb_sense      (old_sense),
      .comb_seq_sense_ready(old_sense_ready),
      .comb_seq_done_valid (old_done_valid),
      .comb_seq_done       (old_done),
      .hif_comb_llr        (llr_tables),
      .hif_comb_timeout    (timeout),
      .hif_comb_fault_clear(fault_clear),
      .comb_seq_fault      (old_fault),
      .comb_seq_cutting    (old_cutting),
      .nand_req_valid      (old_req_valid),
      .nand_req_ready      (req_ready),
      .nand_req            (old_req),
      .nand_data_valid     (data_valid),
      .nand_data_ready     (old_data_ready),
      .nand_data           (data),
      .comb_disp_col_valid (old_col_valid),
      .comb_disp_col       (old_col),
      .disp_comb_col_ready (col_ready)
  );

  int errors = 0;
  int cycle = 0;
  int senses_taken = 0;
  int soft_groups = 0;
  int columns = 0;
  int soft_columns = 0;
  int dones = 0;
  int faults = 0;
  int beats_taken = 0;
  int data_stall_cycles = 0;
  bit fault_seen_q = 1'b0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // outputs compared at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (new_sense_ready !== old_sense_ready) fail("comb_seq_sense_ready differs");
      if (new_req_valid !== old_req_valid) fail("nand_req_valid differs");
      if (new_req_valid && (nand_req_to_port(new_req).base !== old_req)) fail("nand_req differs");
      if (new_data_ready !== old_data_ready) fail("nand_data_ready differs");
      if (new_fault !== old_fault) fail("comb_seq_fault differs");
      if (new_cutting !== old_cutting) fail("comb_seq_cutting differs");
      if (new_done_valid !== old_done_valid) fail("comb_seq_done_valid differs");
      if (new_done_valid) begin
        dones++;
        if (new_done.tag !== old_done.tag || new_done.group_last !== old_done.group_last
            || new_done.error !== old_done.error || new_done.ones !== old_done.ones) begin
          fail("done fields differ");
        end
        for (int r = 0; r < REGIONS_NARROW; r++) begin
          // regions of a cut and filled page are undefined data in both
          if (!new_done.error && new_done.regions[r] !== old_done.regions[r]) begin
            fail($sformatf(
                 "done region %0d: %0d against %0d", r, new_done.regions[r], old_done.regions[r]));
          end
        end
        for (int r = REGIONS_NARROW; r < REGIONS; r++) begin
          if (new_done.regions[r] !== '0) fail($sformatf("done region %0d not zero", r));
        end
      end
      if (new_col_valid !== old_col_valid) fail("comb_disp_col_valid differs");
      if (new_col_valid) begin
        columns++;
        if (new_col.is_soft) soft_columns++;
        // a column in error carries undefined data
        if (new_col.error !== old_col.error || new_col.tag !== old_col.tag
            || new_col.code !== old_col.code || new_col.is_soft !== old_col.is_soft
            || new_col.first !== old_col.first || new_col.last !== old_col.last
            || new_col.col !== old_col.col) begin
          fail("column fields differ");
        end else if (!new_col.error && (new_col.hard !== old_col.hard || new_col.llr !== old_col.llr))
        begin
          int lane;
          lane = 0;
          while (lane < Z_MAX && new_col.llr[lane] === old_col.llr[lane] && new_col.hard[lane] === old_col.hard[lane])
          lane++;
          fail($sformatf(
               "column %0d of tag %0d soft %0b: lane %0d llr %h against %h, hard %b against %b",
               new_col.col,
               new_col.tag,
               new_col.is_soft,
               lane,
               new_col.llr[lane],
               old_col.llr[lane],
               new_col.hard[lane],
               old_col.hard[lane]
               ));
        end
      end
      if (new_fault && !fault_seen_q) faults++;
      fault_seen_q = new_fault;
    end
  end

  // sequencer side: hard reads and whole 3-sense groups (and 7-sense groups when enterprise) in position order, none resumed after a
  // fault
  typedef struct {
    logic [TAG_W-1:0] tag;
    logic [3:0] position;
    logic [3:0] group_size;
    logic is_soft;
    geom_t geom;
    logic [PAGE_TYPE_W-1:0] page_type;
    logic [WL_GROUP_W-1:0] wl_group;
  } plan_t;

  plan_t plan_q[$];

  function automatic void plan_read();
    geom_t geom;
    logic [TAG_W-1:0] tag;
    int size;
    logic [PAGE_TYPE_W-1:0] page_type;
    logic [WL_GROUP_W-1:0] wl_group;
    geom = '0;
    geom.z512 = 1'($urandom % 2);
    geom.n_cols = COL_W'(5 + $urandom % 6);
    geom.shorten = SHORTEN_W'($urandom % 3);
    tag = TAG_W'($urandom);
    size = ($urandom % 3 == 0) ? 1 : (WIDEST && $urandom % 2 == 0) ? 7 : 3;
    page_type = PAGE_TYPE_W'($urandom);
    wl_group = WL_GROUP_W'($urandom);
    for (int p = 0; p < size; p++) begin
      plan_t entry;
      entry.tag = tag;
      entry.position = 4'(p);
      entry.group_size = 4'(size);
      entry.is_soft = (size > 1);
      entry.geom = geom;
      entry.page_type = page_type;
      entry.wl_group = wl_group;
      plan_q.push_back(entry);
    end
  endfunction

  function automatic int beats_of(geom_t geom);
    return (geom.z512 ? 2 * int'(geom.n_cols) : int'(geom.n_cols)) - int'(geom.shorten);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sense_valid <= 1'b0;
    end else if (new_fault) begin
      // the sequencer withdraws its sense and ends the jobs the fault cut
      sense_valid <= 1'b0;
      plan_q.delete();
    end else begin
      if (sense_valid && new_sense_ready) senses_taken++;
      if (!sense_valid || new_sense_ready) begin
        if (plan_q.size() < 4) plan_read();
        if ($urandom % 4 != 0) begin
          plan_t entry;
          entry = plan_q.pop_front();
          if (entry.is_soft && entry.position == 0) soft_groups++;
          sense_valid <= 1'b1;
          sense_tag <= entry.tag;
          sense_page_type <= entry.page_type;
          sense_wl_group <= entry.wl_group;
          sense_voffset <= VOFFSET_W'($urandom);
          sense_position <= entry.position;
          sense_group_size <= entry.group_size;
          sense_beats <= PAGE_BEAT_W'(beats_of(entry.geom));
          sense_page_addr <= $urandom;
          sense_code <= code_ref_t'($urandom);
          sense_geom <= entry.geom;
          sense_is_soft <= entry.is_soft;
        end else begin
          sense_valid <= 1'b0;
        end
      end
    end
  end

  // llr tables change now and then, columns are taken at random
  always @(posedge clk) begin
    col_ready <= ($urandom % 8 != 0);
    if ($urandom % 16 == 0) begin
      llr_tables[$urandom%PAGE_TYPES][$urandom%LLR_SENSE_SETS][$urandom%WL_GROUPS] <= llr_table_t'({
        $urandom, $urandom
      });
    end
  end

  // nand die: requests accepted at random, beats served in order with rare faults, long pauses
  // reach the time-out, and a fault is cleared a few cycles after it is raised
  typedef struct {
    logic [TAG_W-1:0] tag;
    int beats;
  } request_t;

  request_t request_q[$];
  int served = 0;
  int fault_cycles = 0;
  int pause = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_ready  <= 1'b0;
      data_valid <= 1'b0;
    end else begin
      req_ready <= ($urandom % 3 != 0);
      if (new_req_valid && req_ready) begin
        request_t request;
        request.tag   = new_req.tag;
        request.beats = int'(new_req.beats);
        request_q.push_back(request);
      end
      fault_clear <= 1'b0;
      if (new_fault) begin
        request_q.delete();
        served = 0;
        fault_cycles++;
        if (fault_cycles > 20 && $urandom % 4 == 0) fault_clear <= 1'b1;
        data_valid <= ($urandom % 2 == 0);
        data <= nand_data_t'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
      end else begin
        fault_cycles = 0;
        if (data_valid && new_data_ready) begin
          beats_taken++;
          served++;
          if (served == request_q[0].beats) begin
            void'(request_q.pop_front());
            served = 0;
          end
        end
        if (data_valid && !new_data_ready) data_stall_cycles++;
        if (!data_valid || new_data_ready) begin
          if (pause > 0) begin
            pause--;
            data_valid <= 1'b0;
          end else if ($urandom % 2000 == 0) begin
            pause = int'(timeout) + 10;
            data_valid <= 1'b0;
          end else if (request_q.size() > 0 && $urandom % 5 != 0
                       && !(data_valid && new_data_ready && served == 0
                            && request_q.size() == 0)) begin
            int beat;
            int beats;
            beat  = served;
            beats = request_q[0].beats;
            // the beat after a taken last beat belongs to the next request
            if (data_valid && new_data_ready && served == 0) beat = 0;
            data_valid <= 1'b1;
            data.data <= {
              $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
            };
            data.tag <= ($urandom % 500 == 0) ? request_q[0].tag ^ 1 : request_q[0].tag;
            data.last <= (beat == beats - 1) ^ ($urandom % 500 == 0);
            data.error <= ($urandom % 500 == 0);
          end else begin
            data_valid <= 1'b0;
          end
        end
      end
    end
  end

  initial begin
    for (int p = 0; p < PAGE_TYPES; p++)
    for (int s = 0; s < LLR_SENSE_SETS; s++)
    for (int g = 0; g < WL_GROUPS; g++) llr_tables[p][s][g] = llr_table_t'({$urandom, $urandom});
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(negedge clk);
    $display(
        "cycles %0d, senses %0d, soft groups %0d, beats %0d, columns %0d (soft %0d), dones %0d, faults %0d, data stalls %0d",
        cycle, senses_taken, soft_groups, beats_taken, columns, soft_columns, dones, faults,
        data_stall_cycles);
    if (errors == 0 && columns > 0 && soft_columns > 0 && dones > 0 && faults > 0) begin
      $display("PASS lockstep");
    end else begin
      $display("FAIL lockstep: %0d errors", errors);
    end
    $finish;
  end

endmodule
