[tasks]
credits
fair
resend
resend_ram
park
park_ram

[options]
mode prove
credits: depth 3
resend: depth 3
resend_ram: depth 3
fair: depth 3
timeout 240

[engines]
# The credit sums are 2-inductive as they stand. Under abc pdr the credits set
# spent nearly all of its time building the bit-level model, and came close to
# the time-out on a loaded machine.
credits: smtbmc yices
# The fairness helpers make the fair set 3-inductive. Under abc pdr it came
# close to the time-out on a loaded machine.
fair: smtbmc yices
resend: smtbmc yices
resend_ram: smtbmc yices
park: abc pdr
park_ram: abc pdr

[script]
credits: read_slang -DFORMAL -DCHECK_CREDITS -DSYNTHESIS -I rtl/include -I formal/include formal/ingress/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_rr_arb.sv rtl/common/sph_fifo.sv rtl/common/sph_ram_1r1w.sv rtl/front/sph_ingress_credit.sv rtl/front/sph_ingress_grant.sv rtl/front/sph_ingress_park.sv rtl/front/sph_ingress_lane_r.sv rtl/front/sph_ingress_lane_e.sv rtl/front/sph_ingress.sv formal/ingress/sph_formal_requesters.sv formal/ingress/sph_ingress_formal.sv --top sph_ingress_formal
credits: prep -top sph_ingress_formal
resend: read_slang -DFORMAL -DSYNTHESIS -I rtl/include -I formal/include formal/ingress/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_rr_arb.sv rtl/common/sph_fifo.sv rtl/common/sph_ram_1r1w.sv rtl/front/sph_ingress_grant.sv rtl/front/sph_ingress_park.sv rtl/front/sph_ingress_lane_r.sv formal/ingress/sph_formal_requesters.sv formal/ingress/sph_resend_formal.sv --top sph_resend_formal
fair: read_slang -DFORMAL -DCHECK_FAIR -DSYNTHESIS -I rtl/include -I formal/include formal/ingress/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_rr_arb.sv rtl/common/sph_fifo.sv rtl/common/sph_ram_1r1w.sv rtl/front/sph_ingress_grant.sv rtl/front/sph_ingress_park.sv rtl/front/sph_ingress_lane_r.sv formal/ingress/sph_formal_requesters.sv formal/ingress/sph_resend_formal.sv --top sph_resend_formal
resend_ram: read_slang -DFORMAL -DPARK_RAM -DSYNTHESIS -I rtl/include -I formal/include formal/ingress/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_rr_arb.sv rtl/common/sph_fifo.sv rtl/common/sph_ram_1r1w.sv rtl/front/sph_ingress_grant.sv rtl/front/sph_ingress_park.sv rtl/front/sph_ingress_lane_r.sv formal/ingress/sph_formal_requesters.sv formal/ingress/sph_resend_formal.sv --top sph_resend_formal
resend: prep -top sph_resend_formal
fair: prep -top sph_resend_formal
resend_ram: prep -top sph_resend_formal
park: read_slang -DFORMAL -DSYNTHESIS -I rtl/include -I formal/include formal/ingress/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_ram_1r1w.sv rtl/front/sph_ingress_park.sv formal/ingress/sph_park_formal.sv --top sph_park_formal
park_ram: read_slang -DFORMAL -DPARK_RAM -DSYNTHESIS -I rtl/include -I formal/include formal/ingress/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_ram_1r1w.sv rtl/front/sph_ingress_park.sv formal/ingress/sph_park_formal.sv --top sph_park_formal
park: prep -top sph_park_formal
park_ram: prep -top sph_park_formal

[files]
rtl/include/sph_assert.svh ../../rtl/include/sph_assert.svh
formal/include/sph_formal.svh ../include/sph_formal.svh
rtl/pkg/sph_pkg.sv ../../rtl/pkg/sph_pkg.sv
rtl/common/sph_rr_arb.sv ../../rtl/common/sph_rr_arb.sv
rtl/common/sph_fifo.sv ../../rtl/common/sph_fifo.sv
rtl/common/sph_ram_1r1w.sv ../../rtl/common/sph_ram_1r1w.sv
rtl/front/sph_ingress_credit.sv ../../rtl/front/sph_ingress_credit.sv
rtl/front/sph_ingress_grant.sv ../../rtl/front/sph_ingress_grant.sv
rtl/front/sph_ingress_park.sv ../../rtl/front/sph_ingress_park.sv
rtl/front/sph_ingress_lane_r.sv ../../rtl/front/sph_ingress_lane_r.sv
rtl/front/sph_ingress_lane_e.sv ../../rtl/front/sph_ingress_lane_e.sv
rtl/front/sph_ingress.sv ../../rtl/front/sph_ingress.sv
formal/ingress/sph_cfg_formal_pkg.sv sph_cfg_formal_pkg.sv
formal/ingress/sph_formal_requesters.sv sph_formal_requesters.sv
formal/ingress/sph_ingress_formal.sv sph_ingress_formal.sv
formal/ingress/sph_resend_formal.sv sph_resend_formal.sv
formal/ingress/sph_park_formal.sv sph_park_formal.sv

