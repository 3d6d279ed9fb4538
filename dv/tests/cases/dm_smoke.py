BLOCK = "dm"


def build(s):
    width, height = 32, 16
    s.program(width, height, phase=0, chroma=True)
    s.check(0x000)
    scenes = s.scenes("texture")
    rgb = scenes.color_texture(height + 4, width + 4)
    for index in range(2):
        image = scenes.mosaic(rgb[2 * index:2 * index + height, 2 * index:2 * index + width], 0)
        s.frame(scenes.noisy(image, 20))
    s.drain()
    s.check_results()
