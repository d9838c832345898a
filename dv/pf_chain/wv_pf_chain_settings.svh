// correlator settings of a run, as a user would choose them for these collisions
class wv_pf_settings;
  bit puppi_en = 1;
  int unsigned dz_max = 12;
  int unsigned quality_min = 1;
  int unsigned r_em2 = 8;
  int unsigned r_had2 = 64;
  int unsigned r0_2 = 144;
  int unsigned rmin2 = 1;
  int unsigned track_pt_max = 'hFFFF;
  int unsigned ele_tol_shift = 2;
  int unsigned photon_pt_min = 8;
  int unsigned neutral_pt_min = 16;
  int unsigned out_pt_min = 4;
  int unsigned alpha_zero_photon = 108;
  int unsigned slope_photon = 192;
  int unsigned alpha_zero_neutral = 108;
  int unsigned slope_neutral = 192;

  function void registers(ref bit [15:0] addr[$], ref bit [31:0] data[$]);
    addr = '{
        PF_DZ_MAX,
        PF_QUALITY_MIN,
        PF_R_EM2,
        PF_R_HAD2,
        PF_R0_2,
        PF_RMIN2,
        PF_TRACK_PT_MAX,
        PF_ELE_TOL_SHIFT,
        PF_PHOTON_PT_MIN,
        PF_NEUTRAL_PT_MIN,
        PF_OUT_PT_MIN,
        PF_ALPHA_ZERO_PHOTON,
        PF_SLOPE_PHOTON,
        PF_ALPHA_ZERO_NEUTRAL,
        PF_SLOPE_NEUTRAL,
        PF_OUT_LANE_ID,
        PF_CTRL
    };
    data = '{
        dz_max,
        quality_min,
        r_em2,
        r_had2,
        r0_2,
        rmin2,
        track_pt_max,
        ele_tol_shift,
        photon_pt_min,
        neutral_pt_min,
        out_pt_min,
        alpha_zero_photon,
        slope_photon,
        alpha_zero_neutral,
        slope_neutral,
        OUT_LANE_ID,
        {31'h0, puppi_en}
    };
  endfunction

  function void report();
    $display("setting DZ_MAX %0d, QUALITY_MIN %0d, R_EM2 %0d, R_HAD2 %0d, R0_2 %0d, RMIN2 %0d",
             dz_max, quality_min, r_em2, r_had2, r0_2, rmin2);
    $display(
        "setting TRACK_PT_MAX %0d, ELE_TOL_SHIFT %0d, PHOTON_PT_MIN %0d, NEUTRAL_PT_MIN %0d, OUT_PT_MIN %0d",
        track_pt_max, ele_tol_shift, photon_pt_min, neutral_pt_min, out_pt_min);
    $display(
        "setting ALPHA_ZERO_PHOTON %0d, SLOPE_PHOTON %0d, ALPHA_ZERO_NEUTRAL %0d, SLOPE_NEUTRAL %0d",
        alpha_zero_photon, slope_photon, alpha_zero_neutral, slope_neutral);
  endfunction
endclass
