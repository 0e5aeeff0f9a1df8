// host side at its limits, seen at the ports

localparam int unsigned RING_AXI_LIMIT = 8;

bit ring_watch = 1'b0;

// outstanding bursts: a read from its address to its last beat, a write from its address to its
// response
int ring_reads_open = 0;
int ring_writes_open = 0;
int ring_reads_peak = 0;
int ring_writes_peak = 0;

// completion ring as the block was told over apb
longint unsigned ring_cq_base = 0;
longint unsigned ring_cq_entries = 0;
longint unsigned ring_cq_head = 0;
longint unsigned ring_cq_released = 0;
longint unsigned ring_cq_aws = 0;
longint unsigned ring_cq_bs = 0;
int ring_cq_fills = 0;
int ring_cq_checked = 0;
int ring_cq_order[$];
int ring_order_mark = 0;

typedef struct {
  int slot;
  longint unsigned number;
} ring_entry_t;

ring_entry_t ring_cq_pending[$];

function automatic void ring_apb_write(input logic [11:0] addr, input logic [31:0] data);
  case (addr)
    REG_CQ_BASE_LO: ring_cq_base[31:0] = {data[31:5], 5'b0};
    REG_CQ_BASE_HI: ring_cq_base[63:32] = data;
    REG_CQ_SIZE: begin
      ring_cq_entries = longint'(1) << data[3:0];
      ring_cq_head = 0;
      ring_cq_released = 0;
      ring_cq_aws = 0;
      ring_cq_bs = 0;
      ring_cq_pending.delete();
    end
    REG_CQ_HEAD:
    if (ring_cq_entries != 0) begin
      ring_cq_released += (longint'(data[11:0]) + ring_cq_entries - ring_cq_head) % ring_cq_entries;
      ring_cq_head = longint'(data[11:0]);
    end
    default: ;
  endcase
endfunction

// a completion entry goes to the next slot, and only into a slot firmware has released
function automatic void ring_cpl_address(input longint unsigned addr);
  longint unsigned slot;
  longint unsigned held;
  if (ring_cq_entries == 0) begin
    if (ring_watch) fail($sformatf("completion write at %h with no completion ring", addr));
    return;
  end
  slot = ring_cq_aws % ring_cq_entries;
  held = ring_cq_aws + 1 - ring_cq_released;
  if (ring_watch && addr != ring_cq_base + 32 * slot)
    fail($sformatf(
         "completion entry %0d written at %h, expected slot %0d at %h",
         ring_cq_aws,
         addr,
         slot,
         ring_cq_base + 32 * slot
         ));
  if (ring_watch && held > ring_cq_entries - 1)
    fail($sformatf(
         "completion entry %0d written with %0d entries unreleased in a ring of %0d",
         ring_cq_aws,
         held - 1,
         ring_cq_entries
         ));
  if (held == ring_cq_entries - 1) ring_cq_fills++;
  ring_cq_aws++;
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    ring_reads_open = 0;
    ring_writes_open = 0;
    ring_cq_base = 0;
    ring_cq_entries = 0;
    ring_cq_head = 0;
    ring_cq_released = 0;
    ring_cq_aws = 0;
    ring_cq_bs = 0;
    ring_cq_pending.delete();
  end else begin
    // address phases before responses, so a burst issued as another ends counts with it
    if (arvalid && arready) ring_reads_open++;
    if (awvalid && awready) begin
      ring_writes_open++;
      if (awid == AXI_ID_COMPLETION) ring_cpl_address(awaddr);
    end
    if (ring_reads_open > ring_reads_peak) ring_reads_peak = ring_reads_open;
    if (ring_writes_open > ring_writes_peak) ring_writes_peak = ring_writes_open;
    if (ring_watch && ring_reads_open > int'(RING_AXI_LIMIT))
      fail($sformatf("%0d reads outstanding, limit %0d", ring_reads_open, RING_AXI_LIMIT));
    if (ring_watch && ring_writes_open > int'(RING_AXI_LIMIT))
      fail($sformatf("%0d writes outstanding, limit %0d", ring_writes_open, RING_AXI_LIMIT));
    if (rvalid && rready && rlast) ring_reads_open--;
    if (bvalid && bready) begin
      ring_writes_open--;
      if (bid == AXI_ID_COMPLETION) begin
        ring_entry_t pending;
        pending.slot   = ring_cq_entries == 0 ? 0 : int'(ring_cq_bs % ring_cq_entries);
        pending.number = ring_cq_bs;
        if (bresp == AXI_RESP_OKAY) ring_cq_pending.push_back(pending);
        ring_cq_bs++;
      end
    end
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr)
      ring_apb_write(apb_paddr, apb_pwdata);
  end
end

// the host memory takes an entry at its response edge, so the entry is read half a cycle later
always @(negedge clk) begin
  while (ring_cq_pending.size() != 0) begin
    ring_entry_t pending;
    logic [255:0] entry;
    int unsigned cookie;
    bit phase;
    pending = ring_cq_pending.pop_front();
    if (ring_cq_entries == 0) continue;
    entry  = host_read(at(ring_cq_base >> 5, pending.slot));
    phase  = 1'b1 ^ 1'(pending.number / ring_cq_entries);
    cookie = entry[159:128];
    if (ring_watch && entry[0] != phase)
      fail($sformatf(
           "completion entry %0d in slot %0d has phase %0d, expected %0d (cookie %h)",
           pending.number,
           pending.slot,
           entry[0],
           phase,
           cookie
           ));
    if (ring_watch) ring_cq_checked++;
    if (cookie_job.exists(cookie)) ring_cq_order.push_back(cookie_job[cookie]);
  end
end

// completions written out of submission order since the mark
function automatic int ring_out_of_order();
  int n;
  n = 0;
  for (int i = ring_order_mark + 1; i < ring_cq_order.size(); i++)
  if (ring_cq_order[i] < ring_cq_order[i-1]) n++;
  return n;
endfunction

function automatic bit ring_command(input string cmd, input logic [63:0] a[6]);
  case (cmd)
    "ring_watch": ring_watch = a[0] != 0;
    "axi_slow": axi_latency_min = int'(a[0]);
    "ring_mark": begin
      ring_reads_peak = ring_reads_open;
      ring_writes_peak = ring_writes_open;
      ring_order_mark = ring_cq_order.size();
      ring_cq_fills = 0;
    end
    "expect_reads_peak": begin
      note($sformatf("at most %0d reads outstanding since the mark", ring_reads_peak));
      if (ring_reads_peak != int'(a[0]))
        fail($sformatf(
             "at most %0d reads outstanding since the mark, expected %0d", ring_reads_peak, a[0]));
    end
    "expect_writes_peak": begin
      note($sformatf("at most %0d writes outstanding since the mark", ring_writes_peak));
      if (ring_writes_peak != int'(a[0]))
        fail($sformatf(
             "at most %0d writes outstanding since the mark, expected %0d", ring_writes_peak, a[0]
             ));
    end
    "expect_cq_checked": begin
      note($sformatf("%0d completion entries checked for slot and phase", ring_cq_checked));
      if (ring_cq_checked < int'(a[0]))
        fail($sformatf(
             "%0d completion entries checked for slot and phase, expected at least %0d",
             ring_cq_checked,
             a[0]
             ));
    end
    "expect_cq_fills": begin
      note($sformatf("completion ring filled %0d times since the mark", ring_cq_fills));
      if (ring_cq_fills < int'(a[0]))
        fail($sformatf(
             "completion ring filled %0d times since the mark, expected at least %0d",
             ring_cq_fills,
             a[0]
             ));
    end
    "expect_out_of_order": begin
      note($sformatf("%0d completions out of submission order", ring_out_of_order()));
      if (ring_out_of_order() < int'(a[0]))
        fail($sformatf(
             "%0d completions out of submission order, expected at least %0d",
             ring_out_of_order(),
             a[0]
             ));
    end
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction
