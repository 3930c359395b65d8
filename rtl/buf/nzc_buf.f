rtl/buf/nzc_buf_lane.sv
rtl/buf/nzc_buf.sv
