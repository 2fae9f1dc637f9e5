# run.sh appends the [files] section and sources.f from the unit file lists

[tasks]
hard       smt   all_hard
soft       smt   rank3_soft
cover      smt   all_hard    reach       first_cas
wait_hard  pdr   all_hard    wait
wait_soft  pdr   rank3_soft  wait
hard_deep  smt   all_hard
soft_deep  smt   rank3_soft
cover_deep smt   rank3_soft  reach
wait_cover smt   all_hard    reach       wait_reach
wait_inv   ind   all_hard    reach       inv
wait_serve ind   all_hard    reach       inv         service     inv_assumed
wait_ind   ind   all_hard    wait        inv         service     inv_assumed service_assumed
soft_inv   ind   rank3_soft  reach       inv
soft_serve ind   rank3_soft  reach       inv         service     inv_assumed
soft_ind   ind   rank3_soft  wait        inv         service     inv_assumed service_assumed
open_serve ind   rank3_soft  reach       inv         service     inv_assumed open_cas
open_ind   ind   rank3_soft  wait        inv         service     inv_assumed service_assumed open_cas
order_hard ind   all_hard    order       inv         inv_assumed
order_soft ind   rank3_soft  order       inv         inv_assumed
wait_most  smt   all_hard    reach       wait_reach  inv         service
wait_sane  smt   all_hard    reach       wait_reach  inv         service     inv_assumed service_assumed
soft_most  smt   rank3_soft  reach       wait_reach  inv         service
soft_sane  smt   rank3_soft  reach       wait_reach  inv         service     inv_assumed service_assumed

[options]
hard:       mode bmc
hard:       depth 12
soft:       mode bmc
soft:       depth 11
cover:      mode cover
cover:      depth 12
cover:      vcd off
wait:       mode prove
hard_deep:  mode bmc
hard_deep:  depth 24
soft_deep:  mode bmc
soft_deep:  depth 18
cover_deep: mode cover
cover_deep: depth 16
wait_cover: mode cover
wait_cover: depth 24
wait_inv:   mode prove
wait_inv:   depth 3
wait_serve: mode prove
wait_serve: depth 22
wait_ind:   depth 2
soft_inv:   mode prove
soft_inv:   depth 3
soft_serve: mode prove
soft_serve: depth 22
soft_ind:   depth 2
open_serve: mode prove
open_serve: depth 22
open_ind:   depth 2
order:      mode prove
order_hard: depth 2
order_soft: depth 2
ind:        vcd_sim on
wait_most:  mode cover
wait_most:  depth 40
wait_most:  vcd off
wait_sane:  mode cover
wait_sane:  depth 30
wait_sane:  vcd off
soft_most:  mode cover
soft_most:  depth 30
soft_most:  vcd off
soft_sane:  mode cover
soft_sane:  depth 30
soft_sane:  vcd off
multiclock off

[engines]
smt: smtbmc bitwuzla
pdr: abc pdr
ind: smtbmc bitwuzla

[script]
all_hard:   read_slang -D FORMAL -D VD_NO_ASSERT -G SoftRank=0 --unroll-limit=65536 -f defines.f -f sources.f --top vd_arb_formal
rank3_soft: read_slang -D FORMAL -D VD_NO_ASSERT -G SoftRank=1 --unroll-limit=65536 -f defines.f -f sources.f --top vd_arb_formal
prep -top vd_arb_formal

[file defines.f]
wait:       -D VD_WAIT_PROOF
reach:      -D VD_COVER_ONLY
wait_reach: -D VD_WAIT_COVER
first_cas:  -D VD_FIRST_CAS_COVER
order:      -D VD_ORDER_PROOF
open_cas:   -D VD_SOFT_OPEN_CAS
inv:             -D VD_WAIT_INV
service:         -D VD_WAIT_SERVICE
inv_assumed:     -D VD_WAIT_INV_ASSUMED
service_assumed: -D VD_WAIT_SERVICE_ASSUMED
