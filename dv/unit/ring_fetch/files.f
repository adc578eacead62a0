rtl/cz_acl_pkg.sv
rtl/cz_ring_pkg.sv
rtl/cz_ram_pkg.sv
rtl/cz_ram_1r1w.sv
rtl/cz_secded_encode.sv
rtl/cz_secded_decode.sv
rtl/cz_ecc_inject.sv
rtl/cz_inject_once.sv
rtl/cz_ecc_read_decode.sv
rtl/cz_ecc_event_reg.sv
rtl/cz_ecc_ram_1r1w.sv
rtl/cz_update_fifo.sv
rtl/cz_descriptor_buffer.sv
rtl/cz_descriptor_reader.sv
rtl/cz_completion_writer.sv
rtl/cz_ring_fetch.sv
dv/checkers/cz_check_start.sv
dv/checkers/cz_handshake_checker.sv
dv/checkers/cz_descriptor_reader_checker.sv
dv/checkers/cz_descriptor_buffer_checker.sv
dv/unit/ring_fetch/tb_ring_fetch.sv
