import stn_dm_model as dm
from dm_scenario import chroma_noise_knots, chroma_range_knots, chroma_spatial_weights


def build(s):
    # Noisy color textures in every phase with the chroma filter on, measured against the
    # float model given the bit-exact model's green and diagonal decisions.
    width, height = 96, 48
    s.measure = ["accuracy"]
    s.targets = {"accuracy": {"mae": 0.5, "max": 2}}
    profile = {"csw": chroma_spatial_weights(3.0), "cnoise": chroma_noise_knots(scale=1.2),
               "crange": chroma_range_knots(2.0)}
    s.program(width, height, chroma=True, threshold=48, profile=profile)
    for phase in range(4):
        s.write(dm.REG_BAYER, phase)
        for image in s.color_frames(2, height, width, phase=phase, steps=[(2, 2)], noise=20,
                                    seed="phase%d" % phase):
            s.frame(image)
    s.drain()
    s.check_results()
