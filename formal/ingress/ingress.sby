[tasks]
credits
grants
resend

[options]
mode prove
resend: depth 3
timeout 240

[engines]
credits: abc pdr
grants: abc pdr
resend: smtbmc yices

[script]
credits: read_slang -DFORMAL -DCHECK_CREDITS -DSYNTHESIS -I rtl/include -I formal/include formal/ingress/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_rr_arb.sv rtl/common/sph_fifo.sv rtl/front/sph_ingress_credit.sv rtl/front/sph_ingress_grant.sv rtl/front/sph_ingress_lane_r.sv rtl/front/sph_ingress_lane_e.sv rtl/front/sph_ingress.sv formal/ingress/sph_formal_requesters.sv formal/ingress/sph_ingress_formal.sv --top sph_ingress_formal
grants: read_slang -DFORMAL -DCHECK_GRANTS -DSYNTHESIS -I rtl/include -I formal/include formal/ingress/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_rr_arb.sv rtl/common/sph_fifo.sv rtl/front/sph_ingress_credit.sv rtl/front/sph_ingress_grant.sv rtl/front/sph_ingress_lane_r.sv rtl/front/sph_ingress_lane_e.sv rtl/front/sph_ingress.sv formal/ingress/sph_formal_requesters.sv formal/ingress/sph_ingress_formal.sv --top sph_ingress_formal
credits: prep -top sph_ingress_formal
grants: prep -top sph_ingress_formal
resend: read_slang -DFORMAL -DSYNTHESIS -I rtl/include -I formal/include formal/ingress/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_rr_arb.sv rtl/common/sph_fifo.sv rtl/front/sph_ingress_grant.sv rtl/front/sph_ingress_lane_r.sv formal/ingress/sph_formal_requesters.sv formal/ingress/sph_resend_formal.sv --top sph_resend_formal
resend: prep -top sph_resend_formal

[files]
rtl/include/sph_assert.svh ../../rtl/include/sph_assert.svh
formal/include/sph_formal.svh ../include/sph_formal.svh
rtl/pkg/sph_pkg.sv ../../rtl/pkg/sph_pkg.sv
rtl/common/sph_rr_arb.sv ../../rtl/common/sph_rr_arb.sv
rtl/common/sph_fifo.sv ../../rtl/common/sph_fifo.sv
rtl/front/sph_ingress_credit.sv ../../rtl/front/sph_ingress_credit.sv
rtl/front/sph_ingress_grant.sv ../../rtl/front/sph_ingress_grant.sv
rtl/front/sph_ingress_lane_r.sv ../../rtl/front/sph_ingress_lane_r.sv
rtl/front/sph_ingress_lane_e.sv ../../rtl/front/sph_ingress_lane_e.sv
rtl/front/sph_ingress.sv ../../rtl/front/sph_ingress.sv
formal/ingress/sph_cfg_formal_pkg.sv sph_cfg_formal_pkg.sv
formal/ingress/sph_formal_requesters.sv sph_formal_requesters.sv
formal/ingress/sph_ingress_formal.sv sph_ingress_formal.sv
formal/ingress/sph_resend_formal.sv sph_resend_formal.sv
