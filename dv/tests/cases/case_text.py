"""Sequence text shared by the case generators"""


def mutate(rng, letters, text, percent):
    """Copy with substitutions, insertions and deletions at about percent of the sites."""
    out = []
    for letter in text:
        if rng.random() * 100 >= percent:
            out.append(letter)
            continue
        kind = rng.randrange(4)
        if kind < 2:
            out.append(rng.choice([other for other in letters if other != letter]))
        elif kind == 2:
            out.append(letter)
            out.append(rng.choice(letters))
    return "".join(out)
