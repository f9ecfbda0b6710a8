# Lint waivers
