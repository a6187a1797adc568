// Gate-level test configuration

localparam mvr_pkg::cfg_t GATE_CFG = '{
    npipe: 4,
    strip_w: 16,
    max_dim: 32,
    vox_outstanding: 16,
    rob_depth: 32,
    rec_depth: 4,
    shr_outstanding: 8
};
