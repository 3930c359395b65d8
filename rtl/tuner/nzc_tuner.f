rtl/tuner/nzc_tuner_coef_pkg.sv
rtl/tuner/nzc_tuner_nco.sv
rtl/tuner/nzc_tuner_sincos.sv
rtl/tuner/nzc_tuner_mixer.sv
rtl/tuner/nzc_tuner_fir.sv
rtl/tuner/nzc_tuner_hb.sv
rtl/tuner/nzc_tuner_gain.sv
rtl/tuner/nzc_tuner_los_fir.sv
rtl/tuner/nzc_tuner_los.sv
rtl/tuner/nzc_tuner.sv
