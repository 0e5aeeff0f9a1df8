// model of the firmware-visible behavior
typedef struct {
  desc_t desc;
  logic bank;
  status_e status;
  bit pass;
} submission_t;

longint unsigned sq_base;
longint unsigned cq_base;
int unsigned sq_order;
int unsigned cq_order;
int unsigned model_sq_tail;
int unsigned model_cq_head;
bit model_cq_phase;
bit firmware_busy[TAGS];
int unsigned cookie_next = 32'h1000;

seq_job_t expected_jobs[$];
cpl_t expected_fail_cpl[$];
cpl_t expected_seq_cpl[$];
desc_t desc_of_tag[TAGS];
logic bank_of_tag[TAGS];
int unsigned completions_seen = 0;
int unsigned fail_seen = 0;
int unsigned seq_cpl_seen = 0;

function automatic status_e model_check(desc_t desc, logic bank, output bit pass);
  pass = 1'b0;
  if (firmware_busy[desc.tag]) return ST_TAG_IN_USE;
  if (desc.opcode == OP_ENCODE) begin
    if (desc.buf_addr[4:0] != 0) return ST_INVALID_DESC;
  end else if (desc.opcode != OP_READ || int'(desc.stream) >= STREAMS || desc.retries > 8
      || desc.budget == 0 || desc.buf_addr[4:0] != 0) begin
    return ST_INVALID_DESC;
  end
  if (!record_table[bank][desc.code].valid) return ST_BAD_CODE;
  pass = 1'b1;
  return ST_OK;
endfunction

function automatic seq_job_t model_job(desc_t desc, logic bank);
  seq_job_t  job;
  code_rec_t rec;
  rec = record_table[bank][desc.code];
  job.tag = desc.tag;
  job.code.bank = bank;
  job.code.code = desc.code;
  job.stream = desc.stream;
  job.page_type = desc.page_type;
  job.wl_group = desc.wl_group;
  job.flag_stop_default = desc.flag_stop_default;
  job.flag_start_soft = desc.flag_start_soft;
  job.flag_soft_wide = desc.flag_soft_wide;
  job.flag_soft_widest = desc.flag_soft_widest;
  job.page_addr = desc.page_addr;
  job.retries = desc.retries;
  job.budget = desc.budget;
  job.soft_center = desc.soft_center;
  job.geom.z512 = rec.z512;
  job.geom.n_cols = rec.n_cols;
  job.geom.m_rows = rec.m_rows;
  job.geom.shorten = rec.shorten;
  return job;
endfunction

function automatic desc_t make_desc(int unsigned tag, longint unsigned buf_addr);
  desc_t desc;
  desc = '0;
  desc.opcode = OP_READ;
  desc.tag = TAG_W'(tag);
  desc.code = CT_CODE_W'(random_range(0, 3));
  desc.stream = 0;
  desc.page_type = PAGE_TYPE_W'($urandom);
  desc.wl_group = WL_GROUP_W'($urandom);
  desc.flag_stop_default = 1'($urandom);
  desc.flag_start_soft = 1'($urandom);
  desc.flag_soft_wide = 1'($urandom);
  desc.flag_soft_widest = 1'($urandom);
  desc.page_addr = $urandom;
  desc.retries = RETRY_W'(random_range(0, 8));
  desc.budget = BUDGET_W'(random_range(1, 31));
  desc.soft_center = VOFFSET_W'($urandom);
  desc.cookie = cookie_next;
  cookie_next++;
  desc.buf_addr = buf_addr;
  desc.reserved7_6 = {$urandom, $urandom};
  return desc;
endfunction

// place a descriptor at the model tail without ringing the doorbell
function automatic void submit(desc_t desc, logic bank);
  bit pass;
  status_e status;
  cpl_t entry;
  status = model_check(desc, bank, pass);
  mem[(sq_base>>5)+model_sq_tail] = desc;
  bank_of_index[model_sq_tail] = bank;
  if (pass) begin
    firmware_busy[desc.tag] = 1'b1;
    desc_of_tag[desc.tag]   = desc;
    bank_of_tag[desc.tag]   = bank;
    expected_jobs.push_back(model_job(desc, bank));
  end else begin
    entry = '0;
    entry.tag = desc.tag;
    entry.status = status;
    entry.step = STEP_NONE;
    entry.cookie = desc.cookie;
    expected_fail_cpl.push_back(entry);
  end
  model_sq_tail = (model_sq_tail + 1) % (1 << sq_order);
endfunction

function automatic int unsigned sq_room(int unsigned head);
  return ((1 << sq_order) - 1) - ((model_sq_tail - head) & ((1 << sq_order) - 1));
endfunction
