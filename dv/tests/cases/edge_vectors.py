import numpy as np


def displaced(reference, vy, vx):
    """Current frame whose block (k, j) matches the reference moved by (vy[k, j], vx[k, j])"""
    height, width = reference.shape
    y = np.arange(height)[:, None]
    x = np.arange(width)[None, :]
    ry = np.clip(y + vy[y // 8, x // 8], 0, height - 1)
    rx = np.clip(x + vx[y // 8, x // 8], 0, width - 1)
    return reference[ry, rx]


def build(s):
    width, height = 64, 32
    rows, cols = height // 8, width // 8
    s.program(width, height, zero_bias=0)
    first = s.scenes("texture").texture(height, width, amplitude=1400, smooth=1)
    s.frame(first)

    # dy changes every block, dx is +4 in the first column and -4 in the last
    steps = [-4, -2, 0, 2, 4]
    vy = np.array([[steps[(k + j) % 5] for j in range(cols)] for k in range(rows)])
    vx = np.array([[4 if j % 2 == 0 else -4 for j in range(cols)] for k in range(rows)])
    vx[:, 0] = 4
    vx[:, -1] = -4
    s.frame(displaced(s.model_output(), vy, vx))

    # corners point inwards, the rest sweep dx through the whole range
    vy = np.array([[2 if (k + j) % 2 else -2 for j in range(cols)] for k in range(rows)])
    vx = np.array([[steps[j % 5] for j in range(cols)] for k in range(rows)])
    vy[0, 0], vx[0, 0] = 4, 4
    vy[0, -1], vx[0, -1] = 4, -4
    vy[-1, 0], vx[-1, 0] = -4, 4
    vy[-1, -1], vx[-1, -1] = -4, -4
    s.frame(displaced(s.model_output(), vy, vx))

    # excluded vectors: content moved off the frame edges
    vy = np.full((rows, cols), -4)
    vx = np.full((rows, cols), -4)
    vy[-1, :] = 4
    vx[:, -1] = 4
    s.frame(displaced(s.model_output(), vy, vx))
    s.drain()
    s.check_results()
