function automatic bit index_mapped(logic [CT_ADDR_W-1:0] index);
  return index < 13'h40 || index >= 13'(LAYER_BASE);
endfunction

function automatic int edge_slot(code_ref_t code, list_e list, int index);
  return (list == LIST_COLUMN ? 2048 : 0) + 256 * int'(code.code) + index;
endfunction

function automatic bit record_known(bit bank, int code);
  for (int word = 0; word < CT_REC_WORDS; word++) begin
    if (!model_record_known[bank][code][word]) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

// beats of a load, one beat or the whole list for a record outside 1 to 256 edges
function automatic int record_edges(bit bank, int code);
  int edges;
  edges = int'(model_record[bank][code][1][8:0]);
  return (edges == 0) ? 1 : (edges > EDGE_MAX) ? EDGE_MAX : edges;
endfunction

// record word fields
task automatic check_record(code_rec_t got, bit bank, int code, string where);
  logic [CT_WORD_W-1:0] w[CT_REC_WORDS];
  if (!record_known(bank, code)) begin
    return;
  end
  for (int word = 0; word < CT_REC_WORDS; word++) begin
    w[word] = model_record[bank][code][word];
  end
  check_record_words(got, w, bank, code, where);
endtask

task automatic check_record_words(code_rec_t got, logic [CT_WORD_W-1:0] w[CT_REC_WORDS], bit bank,
                                  int code, string where);
  bit ok;
  ok = got.valid == w[0][0] && got.z512 == w[0][1] && got.m_rows == w[0][7:4]
      && got.n_cols == w[0][14:8] && got.shorten == w[0][23:16] && got.parity_mid == w[0][26:24]
      && got.edges == w[1][8:0] && got.parity_shift == w[1][24:16]
      && got.soft_iter_max == w[2][7:0] && got.hard_iter_max == w[2][15:8]
      && got.chan_weight == w[2][17:16] && got.band_bounds[0] == w[5][12:0]
      && got.band_bounds[1] == w[5][28:16] && got.band_bounds[2] == w[6][12:0];
  for (int i = 0; i < 8; i++) begin
    ok = ok && got.offsets[i] == w[3][4*i+:3] && got.offsets[8+i] == w[4][4*i+:3];
  end
  for (int b = 0; b < 4; b++) begin
    ok = ok && got.thresholds[b][0] == w[7][16+4*b+:4] && got.thresholds[b][1] == w[7][4*b+:4]
        && got.thresholds[b][2] == w[6][16+4*b+:4];
  end
  if (!ok) begin
    fail($sformatf("%s: record of bank %0d code %0d differs", where, bank, code));
  end
endtask

// apply one completed register access to the model and compare the answer
task automatic model_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                            logic [APB_DATA_W-1:0] rdata, bit error);
  bit expected_error;
  logic [APB_DATA_W-1:0] expected_rdata;
  bit check_data;
  expected_error = 1'b0;
  expected_rdata = '0;
  check_data = !write;
  case (addr)
    ADDR_CT_CTRL: begin
      if (write) begin
        if (wdata[0]) begin
          if (model_pending) begin
            expected_error = 1'b1;
          end else begin
            model_pending = 1'b1;
            model_point   = hif_ct_sq_tail;
          end
        end
      end else begin
        expected_rdata = {30'b0, model_active, model_pending};
      end
    end
    ADDR_CT_COUNT: begin
      if (write) begin
        expected_error = 1'b1;
      end else begin
        expected_rdata = {9'b0, 7'(model_count[1]), 9'b0, 7'(model_count[0])};
      end
    end
    ADDR_CT_ADDR: begin
      if (write) begin
        model_index = wdata[12:0];
        model_bank  = wdata[16];
      end else begin
        expected_rdata = {15'b0, model_bank, 3'b0, model_index};
      end
    end
    ADDR_CT_DATA: begin
      if (!index_mapped(model_index)) begin
        expected_error = 1'b1;
      end else if (write) begin
        if (model_bank == model_active || model_pending || model_count[model_bank] != 0) begin
          expected_error = 1'b1;
        end else begin
          if (model_index < 'h40) begin
            model_record[model_bank][model_index[5:3]][model_index[2:0]] = wdata;
            model_record_known[model_bank][model_index[5:3]][model_index[2:0]] = 1'b1;
          end else begin
            model_edge[model_bank][model_index[11:0]] = wdata[19:0];
            model_edge_known[model_bank][model_index[11:0]] = 1'b1;
          end
          inval_expected.push_back(model_bank);
          model_index = model_index + 1'b1;
        end
      end else begin
        if (model_index < 'h40) begin
          expected_rdata = model_record[model_bank][model_index[5:3]][model_index[2:0]];
          check_data = model_record_known[model_bank][model_index[5:3]][model_index[2:0]];
        end else begin
          expected_rdata = {12'b0, model_edge[model_bank][model_index[11:0]]};
          check_data = model_edge_known[model_bank][model_index[11:0]];
          if (rdata[31:20] != '0) begin
            fail("edge read with bits 31:20 set");
          end
        end
        model_index = model_index + 1'b1;
      end
    end
    default: fail($sformatf("access to 0x%03x outside the window", addr));
  endcase
  accesses++;
  if (expected_error) begin
    refusals++;
  end
  if (error !== expected_error) begin
    fail($sformatf(
         "%s 0x%03x: error %b, expected %b", write ? "write" : "read", addr, error, expected_error
         ));
  end
  if (check_data && !expected_error && rdata !== expected_rdata) begin
    fail($sformatf("read 0x%03x: 0x%08x, expected 0x%08x", addr, rdata, expected_rdata));
  end
  // an access that returns an error reads as zero
  if (!write && (error || expected_error) && rdata !== '0) begin
    fail($sformatf("refused read 0x%03x: 0x%08x, expected 0", addr, rdata));
  end
endtask

task automatic model_reset();
  model_active = 1'b0;
  model_pending = 1'b0;
  model_point = '0;
  model_ring_cleared = 1'b0;
  model_count = '{default: 0};
  model_index = '0;
  model_bank = 1'b0;
  inval_expected.delete();
  for (int client = 0; client < CT_CLIENTS; client++) begin
    load_open[client]   = 1'b0;
    passed_over[client] = 0;
  end
endtask
