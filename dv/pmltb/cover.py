# Cover point lines


def cover(log, point, reached):
    """Print one cover point of the test plan, reached or not."""
    log.info("cover: %s: %s", point, "reached" if reached else "NOT reached")
    return reached
