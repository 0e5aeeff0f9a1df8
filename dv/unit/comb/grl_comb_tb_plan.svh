// vector file
task automatic load_groups(input string path, ref group_c loaded[$]);
  int fd;
  int r;
  string word;
  logic [NAND_BEAT_W-1:0] data;
  llr_beat_t llr;
  // scanned into locals first, because this simulator drops a scan into a class member's array
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", path));
    $fatal(1);
  end
  forever begin
    group_c group;
    int beats;
    int entries;
    int fields[6];
    int value;
    int scanned;
    int expected;
    r = $fscanf(fd, "%s", word);
    if (r != 1 || word == "end") break;
    if (word != "group") begin
      fail($sformatf("vector file: unexpected '%s'", word));
      $fatal(1);
    end
    group   = new();
    scanned = 0;
    for (int f = 0; f < 6; f++) begin
      scanned += $fscanf(fd, "%d", value);
      fields[f] = value;
    end
    group.shape.z512 = 1'(fields[0]);
    group.shape.n_cols = fields[1];
    group.shape.shorten = fields[2];
    group.g = fields[3];
    group.page_type = fields[4];
    group.wl_group = fields[5];
    group.entries = '0;
    entries = group.table_size();
    scanned += $fscanf(fd, "%s", word);
    for (int e = 0; e < entries; e++) begin
      scanned += $fscanf(fd, "%d", value);
      group.entries[e] = LLR_W'(value);
    end
    beats = beats_of(group.shape);
    for (int p = 0; p < group.g; p++) begin
      group.sense_beat[p] = new[beats];
      for (int b = 0; b < beats; b++) begin
        scanned += $fscanf(fd, "%h", data);
        group.sense_beat[p][b] = data;
      end
    end
    group.llr_beat = new[beats];
    for (int b = 0; b < beats; b++) begin
      scanned += $fscanf(fd, "%h", llr);
      group.llr_beat[b] = llr;
    end
    scanned += $fscanf(fd, "%s", word);
    for (int e = 0; e < REGIONS; e++) begin
      scanned += $fscanf(fd, "%d", value);
      group.regions[e] = value;
    end
    expected = 6 + 1 + entries + (group.g + 1) * beats + 1 + REGIONS;
    if (scanned != expected || word != "regions") begin
      fail($sformatf(
           "%s: group %0d scanned %0d of %0d items", path, loaded.size(), scanned, expected));
      $fatal(1);
    end
    loaded.push_back(group);
  end
  $fclose(fd);
  if (loaded.size() == 0) begin
    fail($sformatf("%s holds no group", path));
    $fatal(1);
  end
endtask

function automatic void add_faults(sense_c s, fault_e kind);
  int beats = s.beat.size();
  case (kind)
    FAULT_ERROR_ONE: s.error[$urandom%beats] = 1'b1;
    FAULT_ERROR_LAST: s.error[beats-1] = 1'b1;
    FAULT_ERROR_FEW: for (int k = 0; k < 3; k++) s.error[$urandom%beats] = 1'b1;
    FAULT_TAG: s.tag_bad[$urandom%beats] = 1'b1;
    FAULT_LAST_EARLY: s.last_bad[$urandom%(beats-1)] = 1'b1;
    FAULT_LAST_MISSING: s.last_bad[beats-1] = 1'b1;
    default: ;
  endcase
endfunction

// the error flag on a beat before the last, or on the last beat
function automatic void force_error(sense_c s, fault_e kind);
  int beats = s.beat.size();
  if (kind == FAULT_ERROR_LAST) s.error[beats-1] = 1'b1;
  else s.error[$urandom%(beats-1)] = 1'b1;
endfunction

function automatic fault_e random_fault(int unsigned fault_pct, bit channel_only);
  if (!chance(fault_pct)) return FAULT_NONE;
  if (channel_only) return fault_e'(FAULT_TAG + $urandom % 3);
  return fault_e'(FAULT_ERROR_ONE + $urandom % (FAULT_KINDS - 1));
endfunction

function automatic sense_c new_sense(shape_t shape);
  sense_c s = new();
  int beats = beats_of(shape);
  s.sense = '0;
  s.sense.req.tag = TAG_W'($urandom);
  s.sense.req.page_addr = $urandom;
  s.sense.req.page_type = PAGE_TYPE_W'($urandom);
  s.sense.req.wl_group = WL_GROUP_W'($urandom);
  s.sense.req.voffset = VOFFSET_W'($urandom);
  s.sense.req.position = '0;
  s.sense.req.group_size = SENSE_POS_W'(1);
  s.sense.req.beats = PAGE_BEAT_W'(beats);
  s.sense.code.bank = 1'($urandom);
  s.sense.code.code = CT_CODE_W'($urandom);
  s.sense.geom.z512 = shape.z512;
  s.sense.geom.n_cols = COL_W'(shape.n_cols);
  s.sense.geom.m_rows = 4'(4 + $urandom % 5);
  s.sense.geom.shorten = SHORTEN_W'(shape.shorten);
  s.sense.is_soft = 1'b0;
  s.beat = new[beats];
  s.error = new[beats];
  s.tag_bad = new[beats];
  s.last_bad = new[beats];
  foreach (s.error[b]) begin
    s.error[b] = 1'b0;
    s.tag_bad[b] = 1'b0;
    s.last_bad[b] = 1'b0;
  end
  s.next_col = s.first_col_index();
  s.group = null;
  s.final_sense = 1'b1;
  s.prior_fault = 1'b0;
  s.write_during = 1'b0;
  s.served = 0;
  s.cut = 1'b0;
  s.cut_last = 1'b0;
  return s;
endfunction

function automatic sense_c make_sense(shape_t shape, fault_e kind);
  sense_c s = new_sense(shape);
  for (int b = 0; b < s.beat.size(); b++) begin
    for (int w = 0; w < NAND_BEAT_W / 32; w++) begin
      s.beat[b][32*w+:32] = $urandom;
    end
  end
  // a few pages of all ones or all zeros to reach the count limits
  if ($urandom % 16 == 0) begin
    logic fill = 1'($urandom);
    for (int b = 0; b < s.beat.size(); b++) s.beat[b] = {NAND_BEAT_W{fill}};
  end
  add_faults(s, kind);
  return s;
endfunction

// a whole group, its senses in position order, each with its own faults, and one chosen
// position that always carries a fault, of a given error kind or of a random kind
task automatic plan_group_of(group_c group, int unsigned fault_pct, bit channel_only,
                             int fault_position = -1, fault_e fault_kind = FAULT_NONE);
  sense_c first;
  sense_c senses[$];
  bit fault_so_far = 1'b0;
  for (int p = 0; p < group.g; p++) begin
    sense_c s = new_sense(group.shape);
    if (p == 0) begin
      first = s;
    end else begin
      s.sense.req.tag = first.sense.req.tag;
      s.sense.code = first.sense.code;
      s.sense.geom.m_rows = first.sense.geom.m_rows;
      s.sense.req.page_addr = first.sense.req.page_addr;
    end
    s.sense.req.page_type = PAGE_TYPE_W'(group.page_type);
    s.sense.req.wl_group = WL_GROUP_W'(group.wl_group);
    s.sense.req.position = SENSE_POS_W'(p);
    s.sense.req.group_size = SENSE_POS_W'(group.g);
    s.sense.is_soft = 1'b1;
    foreach (s.beat[b]) s.beat[b] = group.sense_beat[p][b];
    s.group = group;
    s.final_sense = (p == group.g - 1);
    s.prior_fault = fault_so_far;
    s.write_during = chance(50);
    if (p == fault_position && fault_kind != FAULT_NONE) force_error(s, fault_kind);
    else if (p == fault_position) add_faults(s, random_fault(100, channel_only));
    else add_faults(s, random_fault(fault_pct, channel_only));
    fault_so_far = fault_so_far || s.any_fault();
    senses.push_back(s);
    if (s.final_sense) s.group_senses = senses;
    plan_q.push_back(s);
  end
endtask

task automatic plan_group(int unsigned fault_pct, bit channel_only);
  plan_group_of(groups[next_group%groups.size()], fault_pct, channel_only);
  next_group++;
endtask

task automatic plan_widest(int unsigned fault_pct, bit channel_only, int fault_position = -1,
                           fault_e fault_kind = FAULT_NONE);
  plan_group_of(widest_groups[next_widest%widest_groups.size()], fault_pct, channel_only,
                fault_position, fault_kind);
  next_widest++;
endtask
