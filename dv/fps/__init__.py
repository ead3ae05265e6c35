# Tychy-FPS verification
