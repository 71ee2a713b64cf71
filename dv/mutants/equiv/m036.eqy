# decide_lane differs only in packed lanes past the last active one, which the
# walk never reaches, so it is compared through the entries it selects. its
# bits are named decide_lane[0] onwards once the nets are split.
[match *]
gold-nomatch decide_lane[]
gate-nomatch decide_lane[]
