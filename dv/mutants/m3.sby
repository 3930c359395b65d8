# mutant 3 against the tuner from reset, k-induction with the miter's lemmas
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang @ROOT@/rtl/nzc_pkg.sv @ROOT@/rtl/common/nzc_ram_2p.sv @ROOT@/rtl/macros/fakeregfile_32x46.sv @ROOT@/rtl/macros/fakeregfile_64x64.sv @ROOT@/rtl/macros/fakeregfile_128x64.sv @ROOT@/rtl/tuner/nzc_tuner_coef_pkg.sv @ROOT@/rtl/tuner/nzc_tuner_nco.sv @ROOT@/rtl/tuner/nzc_tuner_sincos.sv @ROOT@/rtl/tuner/nzc_tuner_mixer.sv @ROOT@/rtl/tuner/nzc_tuner_fir.sv @ROOT@/rtl/tuner/nzc_tuner_hb.sv @ROOT@/rtl/tuner/nzc_tuner_gain.sv @ROOT@/rtl/tuner/nzc_tuner_los_fir.sv @ROOT@/rtl/tuner/nzc_tuner_los.sv @ROOT@/rtl/tuner/nzc_tuner.sv @MUTANT@ @ROOT@/formal/nzc_tuner_m3_miter.sv --top nzc_tuner_m3_miter
prep -top nzc_tuner_m3_miter
