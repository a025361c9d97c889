// ============================================================================
// nvu_sfd.f : SFD unit file list
// ============================================================================
+incdir+rtl/include
rtl/sfd/nvu_sfd_win.v
rtl/sfd/nvu_sfd_proj.v
rtl/sfd/nvu_sfd_soft.v
rtl/sfd/nvu_sfd_det.v
rtl/sfd/nvu_sfd_lead.v
rtl/sfd/nvu_sfd_ctrl.v
rtl/sfd/nvu_sfd_rec.v
rtl/sfd/nvu_sfd.v
