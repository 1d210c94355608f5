${HW_ROOT}/dv/models/fakeram7_64x256.sv
