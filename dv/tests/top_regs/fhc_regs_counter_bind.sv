// =============================================================================
// fhc_regs_counter_bind.sv : engine counter checks bound into the registers
// =============================================================================

bind fhc_regs fhc_regs_counter_sva u_counter_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_pstrb  (apb_pstrb),
    .apb_prdata (apb_prdata),
    .apb_pready (apb_pready),
    .err_evt    (err_evt),
    .stat_evt   (stat_evt)
);

bind fhc_top fhc_stat_timing_sva u_stat_timing_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pwrite     (apb_pwrite),
    .apb_paddr      (apb_paddr),
    .apb_pwdata     (apb_pwdata),
    .apb_pstrb      (apb_pstrb),
    .apb_prdata     (apb_prdata),
    .apb_pready     (apb_pready),
    .check_res_valid(check_res_valid),
    .check_res      (check_res)
);
