`verilator_config
// The lane drivers, the byte image and the probes keep their state with blocking assignments in
// clocked blocks, so later statements of the same cycle see the update.
lint_off -rule BLKSEQ -file "*dv/sram/cv_sram_tb.sv"
lint_off -rule BLKSEQ -file "*dv/sram/cv_sram_ram_probe.sv"
lint_off -rule BLKSEQ -file "*dv/sram/cv_sram_queue_probe.sv"
// Sizes, lane numbers and narrow fields are zero-extended into longint address arithmetic on
// purpose.
lint_off -rule WIDTHEXPAND -file "*dv/sram/cv_sram_tb.sv"
lint_off -rule WIDTHEXPAND -file "*dv/sram/cv_sram_tb_pkg.sv"
// Byte addresses are kept in longint and index the byte image, the row counts and the strobe
// lanes directly. Every such address lies inside the SRAM.
lint_off -rule WIDTHTRUNC -file "*dv/sram/cv_sram_tb*.sv" -match "Bit extraction of * requires * bit index, not 64 bits*"
// Random bounds are derived from the longint size constants and fit in 32 bits.
lint_off -rule WIDTHTRUNC -file "*dv/sram/cv_sram_tb.sv" -match "*URANDOMRANGE expects 32 bits on the LHS*"
// Bench state starts from its declared value and is then updated by its processes.
lint_off -rule PROCASSINIT -file "*dv/sram/cv_sram_tb.sv"
lint_off -rule PROCASSINIT -file "*dv/sram/cv_sram_tb_pkg.sv"
// Addresses, records and probe arguments of which a check uses only some bits.
lint_off -rule UNUSEDSIGNAL -file "*dv/sram/*" -match "Bits of *"
// Class members that are used through object handles are not seen as used.
lint_off -rule UNUSEDSIGNAL -file "*dv/sram/cv_sram_txn.sv"
// The package holds both transaction classes, so no single declaration matches the file name.
lint_off -rule DECLFILENAME -file "*dv/sram/cv_sram_txn.sv"
// The decoder model returns the corrected word and the syndrome together, and some checks need
// only the decode result.
lint_off -rule UNUSEDSIGNAL -file "*dv/sram/cv_sram_tb*.sv" -match "*'fixed'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/sram/cv_sram_tb.sv" -match "*'syndrome'*"
// A queue whose depth fills its count width, such as the one-row replay slot, meets the count
// bound by its width alone.
lint_off -rule CMPCONST -file "*dv/checkers/cv_sram_queue_sva.sv" -match "*limited range*"
// The request tasks raise VALID and a falling-edge process drops it after the handshake, because
// two non-blocking writes of VALID in one time step lost a request under Verilator.
lint_off -rule MULTIDRIVEN -file "*rtl/if/cv_sram_word_if.sv" -match "*'req_valid'*"
lint_off -rule MULTIDRIVEN -file "*rtl/if/cv_sram_rec_if.sv" -match "*'req_valid'*"
lint_off -rule MULTIDRIVEN -file "*rtl/if/cv_sram_row_if.sv" -match "*'valid'*"
