from scenario import load_case


def build(s):
    # the same with the first beat of the new geometry sent without tuser
    load_case("dm_geometry_held_start").build(s, tuser=False)
