// ============================================================================
// grm_cfg_bind.sv : attaches grm_cfg_chk to grm_cfg
// ============================================================================

bind grm_cfg grm_cfg_chk u_cfg_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .pready       (pready),
    .pslverr      (pslverr),
    .forward      (forward),
    .shadow_vn    (u_tables.shadow_vn),
    .shadow_vn_inv(u_tables.shadow_vn_inv),
    .cfg_vn_table (cfg_vn_table),
    .cfg_vn_inv   (cfg_vn_inv),
    .cfg_route    (cfg_route)
);
