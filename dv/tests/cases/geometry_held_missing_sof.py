from scenario import load_case


def build(s):
    case = load_case("geometry_held_start")
    case.TUSER = False
    case.build(s)
