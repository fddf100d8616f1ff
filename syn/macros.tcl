# SRAM macros the RAM wrappers can map to
set rsf_macros {
  RM_IHPSG13_1P_2048x64_c2_bm_bist
  RM_IHPSG13_1P_512x64_c2_bm_bist
  RM_IHPSG13_1P_4096x16_c3_bm_bist
  RM_IHPSG13_1P_4096x8_c3_bm_bist
  RM_IHPSG13_2P_1024x32_c2_bm_bist
  RM_IHPSG13_2P_512x32_c2_bm_bist
  RM_IHPSG13_2P_512x16_c2_bm_bist
  RM_IHPSG13_2P_64x32_c2
  RM_IHPSG13_2P_64x22_c2
}
