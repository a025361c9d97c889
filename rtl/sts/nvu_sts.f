// ============================================================================
// nvu_sts.f : STS unit file list
// ============================================================================
+incdir+rtl/include
rtl/sts/nvu_sts_sbox.v
rtl/sts/nvu_sts_aes.v
rtl/sts/nvu_sts_ks.v
rtl/sts/nvu_sts_track.v
rtl/sts/nvu_sts_cir.v
rtl/sts/nvu_sts.v
