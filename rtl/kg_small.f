+incdir+include
+incdir+include/small
-F lib/lib.f
-F fe/fe.f
-F ic/ic.f
-F rs/rs.f
-F cg/cg.f
-F fft/fft.f
-F acq/acq.f
-F corr/corr.f
-F trk/trk.f
-F meas/meas.f
-F host/host.f
kg_top_rb_absent.v
kg_top_rb_merge.v
kg_top.v
