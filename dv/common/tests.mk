TESTS += common_crc16
common_crc16_FLIST := dv/common/tb_lnc_crc16.f
common_crc16_TOP := tb_lnc_crc16
common_crc16_SEEDS := 1 2
common_crc16_PLUSARGS :=
common_crc16_RANDOM_INIT :=

TESTS += common_secded
common_secded_FLIST := dv/common/tb_lnc_secded.f
common_secded_TOP := tb_lnc_secded
common_secded_SEEDS := 1 2
common_secded_PLUSARGS :=
common_secded_RANDOM_INIT :=

TESTS += common_arb
common_arb_FLIST := dv/common/tb_lnc_arb.f
common_arb_TOP := tb_lnc_arb
common_arb_SEEDS := 1 2
common_arb_PLUSARGS :=
common_arb_RANDOM_INIT := lnc_prio_rr_arb

TESTS += common_ram_1r1w
common_ram_1r1w_FLIST := dv/common/tb_lnc_ram_1r1w.f
common_ram_1r1w_TOP := tb_lnc_ram_1r1w
common_ram_1r1w_SEEDS := 1 2
common_ram_1r1w_PLUSARGS :=
common_ram_1r1w_RANDOM_INIT := lnc_ram_1r1w

TESTS += common_cdc_fifo
common_cdc_fifo_FLIST := dv/common/tb_lnc_cdc_fifo.f
common_cdc_fifo_TOP := tb_lnc_cdc_fifo
common_cdc_fifo_SEEDS := 1 2 3
common_cdc_fifo_PLUSARGS :=
common_cdc_fifo_RANDOM_INIT := lnc_cdc_fifo
