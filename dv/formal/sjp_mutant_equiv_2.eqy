# Row 2 inverts check_first_s13, and the stored reference with it, so these
# registers cannot be match points. Their partition is proved sequentially,
# with check_valid_s13 inside so that the proof sees the first load after reset.
[match *]
gold-nomatch check_valid_s13
gold-nomatch check_first_s13
gold-nomatch check_reference
gold-nomatch check_reference_valid
gold-nomatch check_held
