def build(s):
    width, height = 64, 16
    s.program(width, height)
    s.check(0x000)
    scenes = s.scenes("texture")
    canvas = scenes.texture(height + 8, width + 8)
    for index in range(3):
        image = canvas[4:4 + height, 4 + 2 * index:4 + 2 * index + width]
        s.frame(scenes.noisy(image, 20))
    s.drain()
    s.check_results()
