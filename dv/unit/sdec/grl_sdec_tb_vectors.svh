// cases
int unsigned case_count;
int unsigned case_code[$];
int case_stop[$];
int unsigned case_stop_after[$];
bit case_converged[$];
int unsigned case_iterations[$];
int unsigned case_final_weight[$];
int unsigned case_corrected[$];
int unsigned case_summaries[$];
int unsigned case_sum_base[$];
int unsigned sum_check[$];
int unsigned sum_change[$];
int unsigned case_llr_base[$];
logic [Z_MAX-1:0][LLR_W-1:0] llr_mem[$];
int unsigned case_x_base[$];
logic [Z_MAX-1:0] x_mem[$];

task automatic read_vectors();
  int fd;
  int count;
  int value;
  string token;
  logic [Z_MAX-1:0] column;
  logic [Z_MAX-1:0][LLR_W-1:0] llr;
  logic [CT_WORD_W-1:0] word;

  fd = $fopen({vector_dir, "/names.txt"}, "r");
  if (fd == 0) $fatal(1, "cannot open %s/names.txt", vector_dir);
  for (int c = 0; c < CODES; c++) begin
    if ($fscanf(fd, "%s", token) != 1) $fatal(1, "names.txt holds %0d names", c);
    code_name[c] = token;
  end
  $fclose(fd);

  fd = $fopen({vector_dir, "/codes.txt"}, "r");
  if (fd == 0) $fatal(1, "cannot open %s/codes.txt", vector_dir);
  if ($fscanf(fd, "%d", count) != 1 || count != CODES)
    $fatal(1, "codes.txt holds %0d codes", count);
  for (int c = 0; c < CODES; c++) begin
    for (int w = 0; w < CT_REC_WORDS; w++) begin
      if ($fscanf(fd, "%h", word) != 1) $fatal(1, "code %0d record", c);
      code_words[c][w] = word;
    end
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "code %0d edge count", c);
    code_edges[c] = value;
    for (int e = 0; e < value; e++) begin
      if ($fscanf(fd, "%h", word) != 1) $fatal(1, "code %0d edge %0d", c, e);
      code_list[c][e] = word;
    end
    code_rec[c] = rec_decode(code_words[c]);
  end
  $fclose(fd);

  fd = $fopen({vector_dir, "/", vector_name}, "r");
  if (fd == 0) $fatal(1, "cannot open %s/%s", vector_dir, vector_name);
  if ($fscanf(fd, "%d", count) != 1) $fatal(1, "case count");
  case_count = count;
  for (int i = 0; i < count; i++) begin
    int code, stop, after, converged, iterations, final_weight, corrected, sums, check, change;
    if ($fscanf(
            fd,
            "%s %d %d %d %d %d %d %d %d",
            token,
            code,
            stop,
            after,
            converged,
            iterations,
            final_weight,
            corrected,
            sums
        ) != 9 || token != "C" || code < 0 || code >= CODES)
      $fatal(1, "case %0d header", i);
    case_code.push_back(code);
    case_stop.push_back(stop);
    case_stop_after.push_back(after);
    case_converged.push_back(converged != 0);
    case_iterations.push_back(iterations);
    case_final_weight.push_back(final_weight);
    case_corrected.push_back(corrected);
    case_summaries.push_back(sums);
    if ($fscanf(fd, "%s", token) != 1 || token != "S") $fatal(1, "case %0d summaries", i);
    case_sum_base.push_back(sum_check.size());
    for (int s = 0; s < sums; s++) begin
      if ($fscanf(fd, "%d %d", check, change) != 2) $fatal(1, "case %0d summary %0d", i, s);
      sum_check.push_back(check);
      sum_change.push_back(change);
    end
    case_llr_base.push_back(llr_mem.size());
    for (int c = code_first_col(code); c < int'(code_rec[code].n_cols); c++) begin
      if ($fscanf(fd, "%s %h", token, llr) != 2 || token != "L")
        $fatal(1, "case %0d column %0d", i, c);
      llr_mem.push_back(llr);
    end
    case_x_base.push_back(x_mem.size());
    for (int c = 0; c < int'(code_rec[code].n_cols); c++) begin
      if ($fscanf(fd, "%s %h", token, column) != 2 || token != "X")
        $fatal(1, "case %0d decision %0d", i, c);
      x_mem.push_back(column);
    end
  end
  $fclose(fd);
endtask
