# stores kept through reset, checked on a flattened build
# the input cone of each store's write address and data, back to the first flops, holds no
# flop with an asynchronous reset; only the named write enable flops may have one, because a
# reset that falls during a write then drops the write and cannot steer it to another word
# the cone is taken once on whole cells, then again after its cells are mapped to single-bit
# gates, so that a wide cell shared with other logic draws nothing in

setup:
select -set async t:$adff t:$adffe %u t:$aldff %u t:$aldffe %u t:$dffsr %u t:$dffsre %u
select -set flops t:$dff t:$dffe %u t:$sdff %u t:$sdffe %u t:$sdffce %u t:$ff %u @async %u
select -set records w:u_code_table.record_q %ci1 @flops %i
select -assert-min 1 @records
select -set records_enable w:u_code_table.regs_rec_write_s1 %ci1 @flops %i
select -set ram0 t:$memwr_v2 r:MEMID=*u_code_table.g_bank?0?.u_ram.mem %i
select -assert-count 1 @ram0
select -set ram1 t:$memwr_v2 r:MEMID=*u_code_table.g_bank?1?.u_ram.mem %i
select -assert-count 1 @ram1
select -set retry w:u_hif.u_regs.u_tables.offsets_q %ci1 @flops %i
select -assert-min 1 @retry
select -set soft w:u_hif.u_regs.u_tables.soft_step_q w:u_hif.u_regs.u_tables.wide_threshold_q %u %ci1 @flops %i
select -assert-min 2 @soft
select -set llr w:u_hif.u_regs.u_tables.llr_q %ci1 @flops %i
select -assert-min 1 @llr
select -set tables_enable w:u_hif.u_regs.apb_state_q %ci1 @flops %i

records:
log store: code table records
select -set cone @records %ci1 @records %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff
bmuxmap @cone
demuxmap @cone
bwmuxmap @cone
aigmap @cone
select -set cone @records %ci1 @records %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff
select -assert-none @cone %ci1 @async %i @records_enable %d

ram0:
log store: code table edge list ram of bank 0
# the load's address reaches the ram only while the select, which holds through reset, picks it
select -set cone @ram0 %ci1:+$memwr_v2[ADDR,DATA] @ram0 %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff:u_code_table.load_ram_addr
bmuxmap @cone
demuxmap @cone
bwmuxmap @cone
aigmap @cone
select -set cone @ram0 %ci1:+$memwr_v2[ADDR,DATA] @ram0 %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff:u_code_table.load_ram_addr
select -assert-none @cone %ci1 @async %i

ram1:
log store: code table edge list ram of bank 1
select -set cone @ram1 %ci1:+$memwr_v2[ADDR,DATA] @ram1 %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff:u_code_table.load_ram_addr
bmuxmap @cone
demuxmap @cone
bwmuxmap @cone
aigmap @cone
select -set cone @ram1 %ci1:+$memwr_v2[ADDR,DATA] @ram1 %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff:u_code_table.load_ram_addr
select -assert-none @cone %ci1 @async %i

retry:
log store: RETRY offsets
select -set cone @retry %ci1 @retry %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff
bmuxmap @cone
demuxmap @cone
bwmuxmap @cone
aigmap @cone
select -set cone @retry %ci1 @retry %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff
select -assert-none @cone %ci1 @async %i @tables_enable %d

soft:
log store: SOFT_CFG step and threshold
select -set cone @soft %ci1 @soft %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff
bmuxmap @cone
demuxmap @cone
bwmuxmap @cone
aigmap @cone
select -set cone @soft %ci1 @soft %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff
select -assert-none @cone %ci1 @async %i @tables_enable %d

llr:
log store: LLR tables
select -set cone @llr %ci1 @llr %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff
bmuxmap @cone
demuxmap @cone
bwmuxmap @cone
aigmap @cone
select -set cone @llr %ci1 @llr %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff
select -assert-none @cone %ci1 @async %i @tables_enable %d

widest:
log store: LLR_WIDEST tables
select -set widest w:u_hif.u_regs.u_tables.g_widest.llr_widest_q* %ci1 @flops %i
select -assert-min 1 @widest
select -set cone @widest %ci1 @widest %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff
bmuxmap @cone
demuxmap @cone
bwmuxmap @cone
aigmap @cone
select -set cone @widest %ci1 @widest %d %ci*:-$dff,$dffe,$adff,$adffe,$aldff,$aldffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$ff
select -assert-none @cone %ci1 @async %i @tables_enable %d
