"""Search for the odd window indices of the linear check.

With n_0 = 0 every real part has weight 65,536. Three odd indices n_1 = 1, n_2 and n_3 are
chosen to make the smallest, over k = 1..1023, of the largest |sin(2 pi k n_j / 2048)| as large
as possible, and the guaranteed table value is reported. Multiplying every index by one odd number only permutes k, so n_1 = 1 is no loss.
"""
import numpy as np

N2 = 2048
TS = np.rint(65536 * np.sin(2 * np.pi * np.arange(N2) / N2)).astype(np.int64)
TC = np.rint(65536 * np.cos(2 * np.pi * np.arange(N2) / N2)).astype(np.int64)


def main():
    k = np.arange(1, N2 // 2)
    odd = np.arange(1, N2 // 2, 2)
    weight = np.abs(np.sin(2 * np.pi * (np.outer(odd, k) % N2) / N2))
    best = (-1, None)
    for a in range(1, len(odd) - 1):
        pair = np.maximum(weight[0], weight[a])
        worst = np.maximum(pair[None, :], weight[a + 1:]).min(axis=1)
        b = int(np.argmax(worst))
        if worst[b] > best[0]:
            best = (worst[b], (0, 1, int(odd[a]), int(odd[a + 1 + b])))
    points = np.array(best[1])
    sine = np.abs(TS[np.outer(points, k) % N2]).max(axis=0)
    cosine = np.abs(TC[np.outer(points, k) % N2]).max(axis=0)
    print(f"window indices {tuple(int(n) for n in points)}")
    print(f"smallest largest |Ts| {int(sine.min())} ({sine.min() / 65536:.4f}), at k = {int(k[np.argmin(sine)])}")
    print(f"smallest largest |Tc| {int(cosine.min())} ({cosine.min() / 65536:.4f})")


if __name__ == "__main__":
    main()
